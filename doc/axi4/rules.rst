Rules and fault codes
=====================

Each rule is its own fault code (``AF_*`` in ``axi4_pkg``) with an enable bit, a sticky bit
and a counter (:doc:`status`). Sections are of the AMBA AXI and ACE Protocol Specification
Part A, AXI4.

Terms, per channel X, for cycle N (the cycle on the pins; the rule is evaluated in N's E
cycle from the tap flops):

* **reset**: the tapped ARESETn is low in N. **live**: ARESETn is high in N and in N−1.
* **handshake**: X's VALID and READY high in N, ARESETn high in N.
* **waiting**: VALID high and READY low in N, ARESETn high in N.
* **first VALID cycle**: VALID high in N, ARESETn high in N, and N−1 was not a waiting
  cycle of X (so a beat presented at once after the previous handshake has its own first
  cycle). Rules on B and R beats are decided in the beat's first VALID cycle, against the
  tracker state at the start of N; the tracker takes the beat at its handshake.
* **payload**: every field of X's struct (``user`` only when ``USER_W`` > 0); for W also
  the data and strobe, for R the data.
* Address rules are evaluated at each AW or AR handshake, on the handshake's payload.
  ``NB`` = 2\ :sup:`size` bytes, ``BL`` = ``len`` + 1 beats, ``total`` = ``NB`` × ``BL``.

Handshake rules (one set per channel)
-------------------------------------

Code = 4 × channel + rule, channel AW 0, W 1, B 2, AR 3, R 4.

===== ==================== ========== ==========================================================
rule  name                 section    condition (in cycle N)
===== ==================== ========== ==========================================================
+0    ``<X>_VALID_DROP``   A3.2.1     live, N−1 waiting, VALID low in N
+1    ``<X>_UNSTABLE``     A3.2.1     live, N−1 waiting, VALID high in N, payload of N differs
                                      from payload of N−1
+2    ``<X>_VALID_RESET``  A3.1.2     VALID high and (reset, or ARESETn low in N−1): VALID
                                      is low in reset and in the first cycle after it
+3    ``<X>_READY_WAIT``   A3.2.1     waiting, and this wait (the run of consecutive waiting
                                      cycles ending at N) has reached ``ready_limit`` cycles
                                      and was not flagged yet: once per wait
===== ==================== ========== ==========================================================

Codes: ``AF_AW_*`` 0-3, ``AF_W_*`` 4-7, ``AF_B_*`` 8-11, ``AF_AR_*`` 12-15, ``AF_R_*``
16-19. ``<X>_READY_WAIT`` is the specification's recommendation that READY follow VALID in
bounded time, a hang rather than a rule: with a constant limit it fires in the
``ready_limit``-th waiting cycle; after a COMMIT lowers the limit below a running wait it
fires in the first E cycle under the new limit. A reset or a handshake ends a wait.

After the block's reset
-----------------------

The handshake rules need cycle N − 1 of their channel: whether it was a waiting cycle, its
payload and its ARESETn. In N0, the first pin cycle after ``rst_ni`` (the one whose closing
edge is the first with ``rst_ni`` high), they take:

================== ======================================================================
term of N0 − 1     taken as
================== ======================================================================
waiting            no: ``VALID_DROP`` and ``UNSTABLE`` are not evaluated in N0; a VALID
                   high in N0 is a first VALID cycle. From N0 + 1 on, N0's waiting state
                   and payload are in flops and both rules check as always
ARESETn            the pin's value in N0 − 1 (the tap's ARESETn flop samples the pin also
                   while ``rst_ni`` is low): ``VALID_RESET`` checks from N0
the current wait   none: a VALID waiting in N0 starts its wait there, and ``READY_WAIT``
                   fires in the ``ready_limit``-th waiting cycle counted from N0, never
                   earlier than the real wait's
================== ======================================================================

So a VALID already high and waiting when the block leaves reset raises nothing for its own
sake: it is a beat presented in N0, stable from then on.

The address rules check every handshake from N0. The tracker rules (codes 40 to 49) are held
off while the trackers are unsynchronised after the block's reset: until a tapped ARESETn
low or a SYNC command (:doc:`trackers`, last section). A reset of the block applied with the
watched interface in reset ends synchronised, so every rule checks from N0.

Address rules (AW and AR)
-------------------------

Code = 20 + rule (AW) or 30 + rule (AR).

===== ================== ========== ===========================================================
rule  name               section    condition at the handshake
===== ================== ========== ===========================================================
+0    ``BURST_RSVD``     A3.4.1     ``burst`` = 0b11 (reserved burst type)
+1    ``WRAP_LEN``       A3.4.1     ``burst`` = WRAP and ``BL`` not 2, 4, 8 or 16
+2    ``WRAP_ALIGN``     A3.4.1     ``burst`` = WRAP and ``addr`` mod ``NB`` ≠ 0
+3    ``FIXED_LEN``      A3.4.1     ``burst`` = FIXED and ``BL`` > 16
+4    ``CROSS_4K``       A3.4.1     ``burst`` = INCR and (``addr`` mod 4096 rounded down to a
                                    multiple of ``NB``) + ``total`` > 4096
+5    ``SIZE_WIDE``      A3.4.1     ``NB`` > ``DATA_W`` / 8 (``size`` > ``BUS_SIZE``)
+6    ``EXCL_LEN``       A7.2.4     ``lock`` and ``BL`` > 16
+7    ``EXCL_BYTES``     A7.2.4     ``lock`` and (``BL`` not a power of two, or ``total`` >
                                    128)
+8    ``EXCL_ALIGN``     A7.2.4     ``lock``, ``BL`` a power of two, ``total`` ≤ 128 and
                                    ``addr`` mod ``total`` ≠ 0
+9    ``CACHE_RSVD``     A4.4       ``cache[1]`` = 0 and ``cache[3:2]`` ≠ 0 (the reserved
                                    encodings of the memory type table)
===== ================== ========== ===========================================================

A burst with ``BURST_RSVD``, ``WRAP_LEN``, ``WRAP_ALIGN`` or ``SIZE_WIDE`` has no defined
byte lanes: its write beats get no ``WSTRB`` check (every other rule still applies). The
other address faults do not change how the burst is tracked.

Write tracker rules
-------------------

===== =================== ============ =========================================================
code  name                section      condition
===== =================== ============ =========================================================
40    ``WLAST``           A3.2.2       a W beat of a known write: ``last`` ≠ (beat index =
                                       ``len``); beats are counted, so a burst always takes
                                       ``BL`` beats
41    ``WSTRB``           A3.4.3       a W beat of a known write with lanes: a set strobe bit
                                       outside the beat's lanes [lo, hi] (:doc:`trackers`);
                                       an all-zero strobe is legal
42    ``B_NO_ADDR``       A3.3.1, A5   first VALID cycle of B: no tracked write with ``id`` =
                                       BID is outstanding (address handshake in an earlier
                                       cycle, no B yet)
43    ``B_BEFORE_LAST``   A3.3.1       first VALID cycle of B: writes with BID are outstanding,
                                       none has had its last beat's handshake in an earlier
                                       cycle
44    ``B_EXOKAY``        A3.4.4, A7.2 first VALID cycle of B matched to a write: BRESP =
                                       EXOKAY and the write is not exclusive (``lock`` = 0)
===== =================== ============ =========================================================

A W beat's write is *known* at its handshake when a tracked write is waiting for data
(the oldest such write in address order: AXI4 has no write interleaving, section A5); else
the beat is *early* and its rules are decided in the E cycle of its write's address
handshake, all held early beats of that write at once. A B beat is matched to the oldest
outstanding write with its ID whose last beat was accepted in an earlier cycle.

Read tracker rules
------------------

===== =================== ============ =========================================================
code  name                section      condition (first VALID cycle of an R beat)
===== =================== ============ =========================================================
45    ``R_NO_READ``       A3.3.1, A5   no tracked read with ``id`` = RID is outstanding
                                       (address handshake in an earlier cycle, last beat not
                                       yet accepted), and RID has no untracked reads
46    ``RLAST``           A3.2.2       matched: ``last`` ≠ (beat index = ``len`` of the
                                       matched read)
47    ``R_EXOKAY``        A3.4.4, A7.2 matched: RRESP = EXOKAY and the read is not exclusive
===== =================== ============ =========================================================

An R beat is matched to the oldest outstanding tracked read of its RID: reads of one ID
return in order, reads of different IDs may interleave beat by beat (section A5). The beat
index is the number of beats of that read accepted before.

Liveness
--------

===== =============== =========================================================================
code  name            condition
===== =============== =========================================================================
48    ``WR_HANG``     a tracked write with address handshake in cycle A is still outstanding
                      (no B handshake) at the start of cycle A + ``wr_limit`` + 1: flagged
                      in that cycle, once per write
49    ``RD_HANG``     the same for a tracked read, complete at its last beat's handshake,
                      with ``rd_limit``
===== =============== =========================================================================

Liveness is not an AXI rule; it detects a hang. Each tracked transaction counts its wait
(saturating at 65,535) from its address handshake; the fault fires in the first cycle in
which the wait exceeds the limit, so a COMMIT that lowers the limit flags every
transaction already beyond it in the first E cycle under the new limit.

Capacity events
---------------

Not faults: they set their own sticky bits and counters, raise the CAPACITY interrupt
cause, and neither pulse ``trig_o`` nor set ``fault_o``.

===== ================ ==========================================================================
code  name             condition
===== ================ ==========================================================================
0     ``CAP_WR``       an AW handshake in a cycle that starts with ``MAX_WR`` tracked writes
1     ``CAP_RD``       an AR handshake the read tracker cannot take: ``MAX_RD`` tracked reads at
                       the start of the cycle, or reads of its ID already untracked
2     ``CAP_EARLY``    a W beat to be held early while ``EARLY_W`` early beats are held
===== ================ ==========================================================================

What each event stops checking, and when checking resumes, is in :doc:`trackers`. Legal
traffic never raises a fault, whatever the capacity. No capacity event is raised while the
trackers are unsynchronised: they take nothing then.
