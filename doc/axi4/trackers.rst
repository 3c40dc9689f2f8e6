Trackers, liveness and capacity
===============================

Both trackers work in E from the tap flops and their own state flops. A transaction is
*tracked* when its address handshake found room; each check uses the state at the start of
the cycle, and every update lands at its end, so a response in the cycle of its own address
or last data handshake finds nothing (B and R strictly follow, section A3.3.1). While the
tapped ARESETn is low both trackers are empty and take nothing; after the block's own reset
they take nothing until they are synchronised (last section).

Write tracker (``axi4_wr_track``)
---------------------------------

::

   AW hs ──► WRITE TABLE  MAX_WR entries: id, addr, len, size, burst, lock, lanes_ok,
             │            lo of beat 0, data done, wait, hang flagged; age matrix
             └─► ORDER QUEUE (entry numbers of writes waiting for data, address order)
                      │ head
   W hs ──► BURST IN PROGRESS: entry, beat index, lo of the next beat, is-last flag
      └──(no write waiting)──► EARLY QUEUE  EARLY_W strobe summaries {any, first, last lane, last}
   B ────► oldest entry with id = BID and data done (age matrix, one-hot) ──► retire

* **AW handshake, taken** (fewer than ``MAX_WR`` tracked at the start of the cycle, not in
  lost mode): the lowest free entry is written; the new entry is younger than every valid
  one. If a write was waiting for data at the start of the cycle, the entry joins the order
  queue. Otherwise its data may be early: the *early stream* is the held early beats, then
  this cycle's W beat if it has a handshake. The burst takes the first ``min(BL, count)``
  beats of the stream, checks all of them in this E cycle (beat k against WLAST with index
  k and WSTRB with lanes of beat k), and leaves the rest held, in order, for the next
  address. If it needs more, it becomes the burst in progress at beat index ``count``; if
  not, its data is done.
* **W handshake with a write waiting** (order queue not empty at the start of the cycle):
  the beat belongs to the burst in progress and is checked against it; the beat index
  counts; at index ``BL`` the write's data is done and the next queued write becomes the
  burst in progress at beat 0.
* **W handshake with no write waiting** and no AW taken in the cycle: the beat's summary is
  held early. With ``EARLY_W`` already held it is ``CAP_EARLY``.
* **B** in its first VALID cycle is matched (:doc:`rules`); the match holds while the beat
  waits, even if BID changes (``B_UNSTABLE``), and at its handshake the matched entry
  retires. An unmatched B retires nothing.

Byte lanes of beat k, with ``DBB`` = ``DATA_W`` / 8, ``lo`` and ``hi`` lane numbers of
``BUS_SIZE`` bits, ``al`` = address rounded down to ``NB`` (section A3.4.1, Transfer
address and Narrow transfers):

============ ===================================================================================
burst        lo of beat k (hi = ``lo`` rounded down to ``NB``, plus ``NB`` − 1)
============ ===================================================================================
any, k = 0   ``addr`` mod ``DBB`` (an unaligned first beat starts at its address)
INCR, k ≥ 1  (``al`` + k × ``NB``) mod ``DBB``
WRAP, k ≥ 1  (``al`` mod ``DBB`` & ~``wm``) | ((``al`` + k × ``NB``) & ``wm``), ``wm`` =
             min(``total``, ``DBB``) − 1: the beat wraps inside its ``total``-byte window
FIXED        ``addr`` mod ``DBB`` for every beat
============ ===================================================================================

The strobe check of a beat is ``any and (first < lo or last > hi)`` on its strobe summary:
the lanes of a transfer are one contiguous range, so the lowest and highest set strobe
decide it. The burst in progress keeps the next beat's ``lo`` in a flop, computed from the
current one in the E cycle of the beat; an early beat's ``lo`` is computed in parallel for
every position of the early stream (``EARLY_W`` + 1 of them) from the AW payload.

**Lost mode.** ``CAP_WR`` (an AW with the table full) or ``CAP_EARLY`` puts the write
tracker in lost mode at the end of the cycle: the write data stream is one ordered sequence,
so once a write address or an early beat is missing, the position of every later beat is
unknown. In lost mode:

* AW handshakes are not taken (the writes are untracked); held early beats are dropped and
  no beat is held;
* W beats with a tracked write waiting are still checked; every other W beat is not;
* B beats are matched to tracked writes as usual (every untracked write is younger than
  every tracked write of its ID, so BID order still holds); ``B_NO_ADDR`` is not evaluated,
  and a B with no tracked write of its ID is not checked;
* liveness of tracked writes goes on.

Lost mode ends when the write side is quiet, counted from the tap over every write
whether tracked or not: ``wr_open`` (AW handshakes minus B handshakes, not below 0),
``w_lead`` (WLAST handshakes minus AW handshakes, signed) and ``w_mid`` (a W handshake
without WLAST since the last WLAST handshake). A cycle that starts with ``wr_open`` = 0,
``w_lead`` = 0, ``w_mid`` low and has no AW, W or B handshake ends lost mode at its end,
with every tracker structure empty; the next handshake is tracked. The counters are 10 bits
and saturate: at saturation the tracker stays lost until the watched reset. Status bit
``WR_LOST`` shows the mode.

Read tracker (``axi4_rd_track``)
--------------------------------

::

   AR hs ──► READ TABLE  MAX_RD entries: id, addr, len, beat index, is-last flag, lock,
             │           wait, hang flagged; age matrix older[i][j]
             └─(full, or ID untracked)──► UNTRACKED COUNT per ID (4 bits, 2**ID_W of them)
   R ────► match[i] = valid[i] & id[i] = RID;  sel[i] = match[i] & ~|(match & older_than[i])

* **AR handshake**: taken into the lowest free entry when fewer than ``MAX_RD`` reads are
  tracked at the start of the cycle and its ID's untracked count is 0; it is younger than
  every valid entry. Otherwise it is untracked: ``CAP_RD``, and its ID's count goes up.
  Once a read of an ID is untracked, every later read of that ID is untracked too until the
  count is back to 0, so the tracked reads of an ID are always older than its untracked ones.
* **R beat**: the first VALID cycle matches it to ``sel`` (oldest valid entry of RID) and
  checks RLAST against the entry's is-last flag and RRESP against its ``lock``. With no
  match and a zero untracked count it is ``R_NO_READ``; with no match and a nonzero count it
  is a beat of an untracked read and is not checked.
* **R handshake**: the entry matched in the beat's first VALID cycle (kept while it waits,
  even if RID changes) is the one whose beat index counts and its is-last flag is
  recomputed; at the beat with is-last the entry retires. An unmatched beat with RLAST
  lowers its ID's untracked count.
* The untracked count saturates at 15; an ID at 15 stays untracked, and its R beats
  unchecked, until the watched reset. Status bits ``RD_UNTRACKED`` (a count is nonzero)
  and ``RD_STUCK`` (a count is 15) show it.

Liveness
--------

Each tracked entry has a 16-bit saturating wait counter, 1 in the cycle after its address
handshake and counting every cycle; ``WR_HANG`` / ``RD_HANG`` fire for an entry that is
valid, not yet flagged, and whose counter exceeds ``wr_limit`` / ``rd_limit``. The flag is
per entry, so each transaction is flagged at most once. Untracked transactions are not
timed. The record names the lowest flagged entry.

Capacity
--------

================ ========================= ==============================================
event            what stops                resumes
================ ========================= ==============================================
``CAP_WR``       new writes, W beats after the write side is quiet (lost mode above)
                 the tracked ones, early
                 beats, ``B_NO_ADDR``
``CAP_EARLY``    the same                  the same
``CAP_RD``       reads and R beats of that its ID's untracked reads have all returned
                 ID only                   their last beat
================ ========================= ==============================================

Synchronisation after the block's reset
---------------------------------------

The block's own reset (``rst_ni``) may come while the watched interface is busy. The
transactions in flight then are unknown to the trackers, and no beat that follows can be
tied to an address seen since the reset: AXI4 lets a write beat come before or after its
address, so a W beat may end a burst from before the reset or start one still to come; and
a B or R beat of an ID follows every earlier transaction of that ID, so even a tracked
address does not tell whose response a beat is. So after ``rst_ni`` both trackers are
*unsynchronised*: they place nothing and fault nothing until they are told the interface is
empty, by the watched reset or by software.

::

   rst_ni ──► UNSYNCHRONISED ──(tapped ARESETn low in an E cycle)──► SYNCHRONISED
                    │          ──(SYNC command, its S1 cycle)──────►   (checking as
                    │                                                   before; SYNC
                    └─ W, B, R handshakes counted (REG_UNPLACED)        does nothing)

In an E cycle that starts unsynchronised:

* AW and AR handshakes are not taken; no W beat is checked or held early; no B or R beat is
  matched, so nothing retires. Both trackers stay empty (tables, order queue, burst in
  progress, early queue, lost mode, quiet counters, untracked counts all at their reset
  values), as in a cycle of the watched reset.
* Every W, B and R handshake is a beat that *cannot be placed*: it adds 1 to the unplaced
  counter (up to 3 in a cycle, one per channel). AW and AR handshakes are not counted.
* None of the tracker codes is raised (``WLAST``, ``WSTRB``, ``B_NO_ADDR``,
  ``B_BEFORE_LAST``, ``B_EXOKAY``, ``R_NO_READ``, ``RLAST``, ``R_EXOKAY``, ``WR_HANG``,
  ``RD_HANG``), and none of the capacity events (``CAP_WR``, ``CAP_RD``, ``CAP_EARLY``).
* The handshake rules of all five channels and the address rules of AW and AR check as
  always (:doc:`rules`), from the first cycle after the reset.
* The history takes its entries as always; a W beat's "early" flag is set (no write is
  known) and its beat index is 0, an R beat's index is 0.

The state is one flop, set by ``rst_ni``; status bit ``UNSYNC`` (REG_STATUS) shows it, and
REG_TRACK reads 0 while it is set. It clears at the end of the E cycle of the event:

===================================== ================================ =======================
event                                 last unsynchronised E cycle      first pin cycle tracked
===================================== ================================ =======================
ARESETn low in the last cycle of the  none                             N0, the first pin
block's reset (cycle R, whose                                          cycle after the
closing edge is the last with                                          reset
``rst_ni`` low)
ARESETn low in pin cycle A (A ≥ N0)   the E cycle of A                 A + 1 (tracking starts
                                                                       as after any watched
                                                                       reset)
SYNC with its S1 in cycle C           the E cycle in C (pins of C − 1) C: the E cycle after
                                                                       S1 is the first
                                                                       checked
===================================== ================================ =======================

After ARESETn the trackers are empty because the interface is: nothing can be in flight
across a watched reset, and the first cycle after it has no VALID (``VALID_RESET``). The
tap's ARESETn flop takes the pin at every clock edge, also while ``rst_ni`` is low (it is
the only tap control flop without a reset), so ARESETn low in cycle R counts as an assertion
seen: a block reset applied with the interface in reset, as every bench applies it, ends
synchronised and checks exactly as before.

**SYNC.** A REG_COMMAND write with code 8 (:doc:`registers`) is software's statement that no
transaction is in flight on the interface: every address handshake has had its response
(B, or R with RLAST) and every W beat has been accepted. While unsynchronised, it clears the
state at the end of its S1 cycle, with the trackers empty; the handshakes on the pins from
the S1 cycle on are tracked and checked. While synchronised it does nothing (and is no
error): it never empties a tracker that holds transactions, so it does not end lost mode or
an untracked count; those keep their own resynchronisation (above). A SYNC in the S1 cycle
that sees ARESETn low has the same effect as either alone.

If a transaction is in fact in flight at the S1 cycle, the checker takes the interface as
empty and checks what follows against that:

* its B: ``B_NO_ADDR``, or, when a write of BID has been tracked since, matched to that
  write (``B_BEFORE_LAST``, ``B_EXOKAY`` against it, and it retires it);
* its R beats: ``R_NO_READ``, or matched to a read of RID tracked since (``RLAST``,
  ``R_EXOKAY`` against it);
* its remaining W beats: held early and taken by the next write address as its first beats
  (``WLAST``, ``WSTRB`` against that burst; ``CAP_EARLY`` and lost mode past ``EARLY_W``);
* a B or R beat already waiting at the S1 cycle (its first VALID cycle before it) is neither
  matched nor counted, wherever its handshake falls: its rules are decided in its first VALID
  cycle, which was unsynchronised.

These faults report that the interface was not empty at the SYNC; they are not false alarms
on legal traffic. Software issues SYNC only when it knows the interface idle (its managers
stopped and their responses all back).

**Unplaced counter.** 16 bits, saturating at 65,535, reset to 0 by ``rst_ni`` and not by
ARESETn or SYNC (it keeps what was counted before synchronisation), read at REG_UNPLACED.
It is a W-stage counter like the fault counters (:doc:`status`): a beat whose handshake is
on the pins in cycle N is counted at the end of N + 2 and visible to a read whose S1 cycle
is N + 3 or later. CLEAR restarts it at the beats of the W cycle it falls in (the E cycle
before its S1 cycle), as a fault counter restarts at that cycle's fault.
