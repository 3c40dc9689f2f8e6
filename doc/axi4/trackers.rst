Trackers, liveness and capacity
===============================

Both trackers work in E from the tap flops and their own state flops. A transaction is
*tracked* when its address handshake found room; each check uses the state at the start of
the cycle, and every update lands at its end, so a response in the cycle of its own address
or last data handshake finds nothing (B and R strictly follow, section A3.3.1). While the
tapped ARESETn is low both trackers are empty and take nothing.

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
