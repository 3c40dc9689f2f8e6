Verification
============

The block is verified against a Python reference model written from this chapter and from
the AMBA AXI and ACE Protocol Specification (AXI4), not from the RTL. Every expected value comes from the model or from a hand-worked case, never from the
design. ``make test-axi4`` runs ``python -m pytest -q axi4/tests``: the model's unit tests,
the top-level bench on four builds, and the checker-reset bench on two of them.

Method
------

::

   LegalBus (manager + subordinate) ──► pins, cycle by cycle ──┬──► axi4_checker (Verilator)
   directed cases (hand-worked)     ──►                        │       │ trig_o fault_o irq_o
   register accesses                ──►                        │       │ slv_gnt_o slv_rsp_o
                                                               └──► Block model ──► compared
                                                                                   every cycle

* The bench drives the watched pins and the register port at the falling edge and compares
  ``trig_o``, ``fault_o``, ``irq_o``, ``slv_gnt_o`` and every response word with the model
  in every cycle. Status, records, counters, tracker fill, history entries and errors are
  therefore checked through the register port, bit for bit.
* ``trig_o`` latency is measured for every E cycle with an enabled violation: it must rise
  within 2 cycles of the violating handshake's cycle.
* Assertions on (``--assert``), random initial state (``--x-initial unique --x-assign
  unique``, ``+verilator+rand+reset+2``), fixed seeds (simulator 7, traffic seeds in the
  cases), a cycle watchdog in the bench (300,000 cycles per simulation). ``clk_i`` and
  ``rst_ni`` are driven low at time 0, before the simulator evaluates its first edge, so no
  assertion ever samples the random state that precedes the first reset.

Reference model (``axi4/tests/axi4_model/``)
--------------------------------------------

================ ============================================================================
file             content
================ ============================================================================
``defs.py``      channels, the 50 fault codes and their channels, capacity events, interrupt
                 causes, configuration with its validation and register words, register map
``rules.py``     address rules of one AW or AR payload, byte lanes of a beat, strobe summary
``checker.py``   E stage: handshake rules per channel, address rules, write tracker (table by
                 age, in-order data queue, beat counter, early beats, lost mode and the quiet
                 detector), read tracker (table by age, oldest per RID, untracked counts),
                 liveness, capacity events, each violation's context; the unsynchronised
                 state after the block's reset (nothing taken, matched or faulted, W, B and
                 R handshakes counted as unplaced) and its end at a tapped ARESETn low or a
                 SYNC
``block.py``     the whole block per cycle: tap (its ARESETn flop keeps the pin of the last
                 reset cycle), E/W registers, unplaced counter, status banks (sticky bits,
                 counters, first-violation record), history ring, configuration shadow,
                 register port (latency 4, error log, interrupts), time base and latches
``traffic.py``   the bench's AXI4 manager and subordinate (below); byte lanes from the
                 transfer equations of AXI4 section A3.4.1, independent of ``rules.py``
``scenarios.py`` directed cases, each with its fault code and record worked out by hand
================ ============================================================================

Manager and subordinate
-----------------------

``LegalBus``     joins a ``Manager`` (AW, W, AR sources; B, R sinks) and a ``Subordinate`` (AW,
W, AR sinks; B, R sources) and produces one set of pins per cycle:

* every burst type; INCR lengths 1 to 256 (with bursts that end exactly at a 4 KB
  boundary), FIXED 1 to 16, WRAP 2, 4, 8, 16; every size up to the bus; unaligned INCR and
  FIXED addresses; random legal strobes within the lanes (all, some or none); every legal
  cache encoding;
* write data ahead of its address, up to ``EARLY_W`` beats; B only after the address and
  the last beat, reordered across IDs, in order per ID; read data interleaved beat by beat
  across IDs, in order per ID; exclusive read and write pairs with EXOKAY or OKAY;
* random VALID gaps and READY back-pressure on all five channels, re-drawn from time to time
  (from always ready to 15 %); payloads held while waiting;
* channels held back: VALID low on chosen channels (to fill the trackers), READY low on
  chosen channels (a VALID kept waiting, across the block's reset);
* optional limits above the trackers' capacity (capacity tests) and optional faults on the
  pins (perturbed traffic: a strobe bit, EXOKAY, a reserved cache or burst, a BID, RLAST,
  data or address changed for one cycle).

Unit tests (``axi4/tests/test_model.py``)
-----------------------------------------

================================= ==================================================================
test                              checks
================================= ==================================================================
lanes_match_transfer_equations    the lane formula against the transfer equations, every burst type,
                                    size, length 1-16 and start address 0-63, buses of 4, 8, 16 bytes
lanes_hand_worked                 narrow INCR, WRAP on 64 and 128-bit buses, strobe summaries
address_rules_hand_worked         4 KB boundary (exact end, unaligned start, 256 beats), FIXED and
                                    WRAP lengths, WRAP alignment, size, exclusive rules, all 16 caches
directed_case (x 4 builds)        every directed case below raises exactly its code, its count,
                                    its record context and its capacity events
trig / status timing              ``trig_o`` in N+2, ``fault_o`` and sticky bits in N+3, record
                                    time = E cycle
disabled, limits, lowest code     a disabled code is ignored; a limit lowered during a wait fires
                                  once in the first cycle under it; the record takes the lowest code
history                           freeze after ``freeze_count`` entries, trigger entry, entry fields
trigger cycle's freeze count      the runs of ``commit_freeze_count_boundary`` at depths 16 and 64:
                                    frozen or not, valid count and trigger index as hand-worked; 8 to
                                    2 with the COMMIT accepted beside a reserved AR burst: 9 entries
register port                     read latency, unmapped and running-history errors, error count
commit validation                 reasons 1 and 3 rejected (old set kept), then a landing
legal traffic (x 4 builds)        30,000 cycles of random legal traffic: no fault, no capacity
                                    event, early beats and interleaved reads seen
counter and wait saturation       the top-level saturation case, hand-worked
over capacity                     traffic beyond ``MAX_WR``, ``MAX_RD``, ``EARLY_W``: all three
                                    capacity events, no fault, lost mode ends at every quiet interface
================================= ==================================================================

Directed cases
--------------

Each case starts from a watched reset (two cycles) and idle cycles, ends with idle cycles,
and is run at every build. A violating case names its code and its record (ID, address,
beat); its legal neighbour raises nothing.

=================== ============================================================================
rules               violation / nearest legal case
=================== ============================================================================
VALID_DROP (x5)     VALID low after a waiting cycle (payload held) / VALID kept to the handshake
UNSTABLE (x5)       payload changed while waiting (AW/AR address, W data, BRESP, R data) / held
VALID_RESET (x5)    VALID in the first cycle after ARESETn, and in reset / one cycle later
READY_WAIT (x5)     ``ready_limit`` = 5: a wait of 5 cycles / of 4
BURST_RSVD          burst 0b11 / INCR (also: its write beats get no WSTRB check)
WRAP_LEN            WRAP of 3 beats / a WRAP of 16
WRAP_ALIGN          WRAP from 0x102, size 4 bytes / from 0x104
FIXED_LEN           FIXED of 17 beats / of 16
CROSS_4K            INCR 0xFF0 x 5 beats of 4 / 4 beats ending exactly at 4 KB; 0x1FF5 / 0x1FF3
                    unaligned; 256 single bytes from 0x2F01 / from 0x2F00
SIZE_WIDE           size one above the bus / the bus width
EXCL_LEN            exclusive of 32 beats / of 16
EXCL_BYTES          exclusive of 3 beats / 16 beats of 8 bytes (128 bytes)
EXCL_ALIGN          exclusive 16 bytes at 0x108 / at 0x110
CACHE_RSVD          cache 0b0100 / 0b0110
WLAST               missing on the last beat, early on a middle beat, wrong on a held early beat
                    / on the right beat, with and without early data
WSTRB               a lane outside the beat's lanes for narrow INCR, unaligned first beat, WRAP
                    (also with early data), FIXED / the allowed lanes (a zero strobe included)
B_NO_ADDR           no write, B in its write's address cycle, another ID / B after address+data
B_BEFORE_LAST       B in the cycle of the last beat / the cycle after
B_EXOKAY            EXOKAY for a normal write, per-ID order of two writes / for an exclusive write
R_NO_READ           no read, R in its read's address cycle / the cycle after
RLAST               early, missing, on the second read of one ID / right, interleaved IDs
R_EXOKAY            EXOKAY for a normal read / for an exclusive read
B/R UNSTABLE match  an ID changed while a B or R beat waits keeps its first-VALID match
WR_HANG, RD_HANG    ``wr_limit`` = ``rd_limit`` = 6: response in cycle A + 7 / in A + 6
CAP_WR/RD/EARLY     ``MAX`` + 1 in flight: the capacity event, no fault / ``MAX`` in flight: none;
                    after lost mode and a quiet cycle a B_NO_ADDR is caught again; 15 untracked
                    reads of one ID (the count saturates, the ID stays untracked)
=================== ============================================================================

Top-level bench (``axi4/tests/top/``)
-------------------------------------

Builds (DATA_W, ID_W, USER_W, MAX_WR, MAX_RD, EARLY_W, HIST_DEPTH): ``d64i4`` (64, 4, 0, 16,
16, 8, 64, every test), ``d32i4`` (32, 4, 2, 4, 4, 4, 16), ``d128i4`` (128, 4, 0, 8, 8, 4,
64), ``d64i8`` (64, 8, 0, 16, 16, 8, 64); the last three run the cases marked S.

================================ == ==============================================================
test                             S  checks
================================ == ==============================================================
identification                   S  magic, version, parameter words, code counts, reset set
rule_<case> (one per case)       S  the directed cases above through the whole pipeline: ``trig_o``
                                    within 2 cycles, sticky bits, counter, record with its time
capacity_limits                  S  legal traffic beyond every capacity: events, no fault;
                                    checking resumes after a quiet interface
legal_traffic                    S  20,000 cycles of random legal traffic, no fault; a software
                                    freeze and the whole ring read back
perturbed_traffic (3 variants)   S  random traffic with faults on the pins: every output and
                                    every counter as the model's (all faults; W payload faults
                                    only on W handshakes; and without BID changes)
register_traffic (2 variants)       random reads, W1C writes, commands and COMMITs of random
                                    sets during perturbed traffic (with and without SW_TRIGGER)
sw_trigger_entry                    SW_TRIGGER with an entry in every cycle: trigger entry and
                                    freeze position
saturation_limits                   65,540 violating cycles: the counter stops at 65,535; a READY
                                    wait at the reset limit fires in its 65,535th cycle; a write
                                    open for longer is no hang at the reset limit
history_freeze_and_readout       S  freeze counts 3, 0 and DEPTH-1; reads while RECORDING, POST,
                                    beyond the valid count; REARM
register_errors                     every slave error cause, the error log, its interrupt
commit_validation                   every reject reason, a landing, limits lowered during a wait
                                    and during an outstanding read, a disabled code
trig_in_and_time_base               ``trig_i`` with and without ``trig_in_en``, SW_TRIGGER, time
                                    load and atomic reads
commit_freeze_count_boundary     S  ``freeze_count`` 8 to 2 and 2 to 8 by a COMMIT whose S1 cycle is
                                    3 cycles before to 3 after the trigger's E cycle (a reserved AR
                                    burst; a tapped ``trig_i`` with ``trig_in_en`` changed too), and
                                    beside a SW_TRIGGER, 1 to 3 cycles either side; legal entries
                                    after it: state, valid count, write position, trigger index and
                                    the frozen ring read back (also at the further parameter builds)
hist_trig_unplaced                  REG_HIST_TRIG with no trigger since the re-arm
reset_in_operation               S  ``rst_ni`` during traffic (with ARESETn), ARESETn alone
cover_points                        every cover point below was hit
power_up_second_seed                the identification case from a second random initial state
================================ == ==============================================================

Cover points (cocotb-coverage, exported to ``cover.yml`` in the build folder):

=================== ===============================================================
point               bins
=================== ===============================================================
``top.rule``        every fault code (50), enabled, through the pipeline
``top.capacity``    every capacity event (3)
``top.burst``       FIXED, INCR, WRAP, reserved, per address channel (cross)
``top.size``        every size up to the bus (and one above it)
``top.length``      1, 2-16, 17-255, 256 beats
``top.stall``       per channel: handshake at once, after 1, 2-3, 4 or more wait cycles
=================== ===============================================================

Checker-reset bench (``axi4/tests/reset/``)
-------------------------------------------

The block's own reset while the watched interface is busy (:doc:`trackers`, Synchronisation
after the block's reset; :doc:`rules`, After the block's reset). It reuses the top-level
harness and environment unchanged (``axi4_top_tb.sv``, ``axi4_top_env.py``): ``rst_ni`` is
pulled low for some cycles while the bench goes on driving the watched pins, and the model
restarts at the release with the tap's ARESETn flop holding the pin of the last reset cycle.
Every output is compared in every cycle and every register read word for word, as in the top
bench; each directed case also checks the model against its hand-worked faults, record
(with its time where stated), unplaced count and UNSYNC state. Builds ``d64i4`` (every test)
and ``d32i4`` (every test but ``unplaced_saturation``), the top bench's build folders.

The model's own tests of the same rules run without a simulator
(``axi4/tests/reset/test_reset_model.py``): every first-cycle and VALID_RESET case of the
table below against its hand-worked faults and record; the unplaced counter's timing (a beat
in pins cycle N counted at the end of N + 2), its restart at CLEAR and that SYNC keeps it;
random traffic with the reset at a busy point at five builds (the four above and MAX_WR =
MAX_RD = 2, EARLY_W = 1), three points each: no fault, no capacity event, every tracker
structure at its reset value while unsynchronised, then ARESETn, legal traffic and an
orphan B caught; SYNC while synchronised keeps a tracked write.

Reset points of the random cases: the traffic runs until a cycle with a write burst partly
sent, writes waiting for their B, reads outstanding, a read partly returned and one to three
VALIDs waiting; those VALIDs are kept waiting (READY low) through ``rst_ni`` (1 to 5 cycles,
ARESETn high, the other channels going on) and the first two cycles after it.

==================================== =====================================================================
test                                 checks
==================================== =====================================================================
reset_traffic_then_aresetn           three seeds and reset points: no fault, no capacity event, UNSYNC,
                                     REG_TRACK 0 and the unplaced count read under traffic; ARESETn in the
                                     middle of the traffic synchronises: new legal traffic raises nothing,
                                     the unplaced count is kept, an orphan B (``B_NO_ADDR``) and a missing
                                     WLAST (``WLAST``) are caught
reset_traffic_then_sync              two seeds and reset points, traffic above the trackers' capacity while
                                     unsynchronised (no capacity event; the bench checks that the capacity
                                     was exceeded); drained, SYNC at the quiet point, tracked legal traffic
                                     raises nothing; ``B_NO_ADDR``, ``R_NO_READ`` and ``WLAST`` caught
reset_perturbed_traffic              rst_ni at a busy point, then 3,000 cycles of traffic with faults on
                                     the pins: the handshake codes as the model's, no tracker code and no
                                     capacity event while unsynchronised, every counter read back
channel_rules_first_cycle            ARESETn high, a VALID waiting across ``rst_ni``: a payload changed in
                                     N0 is legal; ``AW_UNSTABLE``, ``R_UNSTABLE``, ``W_VALID_DROP`` and
                                     ``B_VALID_DROP`` in N0 + 1; ``AW_CROSS_4K`` and ``AR_BURST_RSVD`` on
                                     handshakes of N0, ``AR_EXCL_BYTES`` in N0 + 1; records and times
ready_wait_from_n0                   an AR waiting 20 cycles before the reset and across it: with
                                     ``ready_limit`` 40 committed after it, ``AR_READY_WAIT`` fires for
                                     pins cycle N0 + 39 (record time 40)
valid_reset_first_cycle              per channel: VALID in N0 with ARESETn low in N0 (in reset), with
                                     ARESETn low in the last reset cycle and high in N0 (with the orphan
                                     B or R rule for B and R), and the legal case with ARESETn high in both
synchronised_at_once                 ARESETn low in the last reset cycle: an orphan B in N0 + 1 is caught;
                                     ARESETn low in a later cycle A: beats up to A − 1 counted, an orphan
                                     after it caught; SYNC in cycles with ARESETn low
sync_write_in_flight                 SYNC with a write's address and first beat before it: its last beat is
                                     held early and taken by the next address (``WLAST`` at beat 0), its B
                                     is ``B_NO_ADDR``
sync_b_matched_to_later_write        an old B before a tracked write's last beat (``B_BEFORE_LAST``), an
                                     old EXOKAY B matched to a tracked write (``B_EXOKAY``) and retiring
                                     it, so that write's own B is ``B_NO_ADDR``
sync_read_in_flight                  an old last R beat taken as beat 0 of a read tracked after the SYNC:
                                     ``RLAST`` twice, then ``R_NO_READ``
sync_beats_waiting                   a B and an R waiting across the SYNC while a write and a read of their
                                     IDs are tracked: neither matched nor counted at their handshakes
sync_boundary                        SYNC's S1 in cycle C: a B of C − 1 counted and its AR not taken (its R
                                     is ``R_NO_READ``), the AR of C tracked; a W waiting across the SYNC is
                                     held early and taken by the next address
sync_keeps_lost_mode                 SYNC while synchronised: lost mode, an untracked read and the tracked
                                     counts stay; they end by their own rules; an orphan B caught after
unsync_registers                     status, tracker fill and the unplaced count read every few cycles
                                     under traffic; CLEAR restarts the count; the history of unsynchronised
                                     traffic frozen and read back; REG_UNPLACED read-only; codes 6, 7, 9
                                     still ``WR_BAD_COMMAND``; SYNC clears UNSYNC, SYNC again changes
                                     nothing and logs nothing, a write in flight stays tracked
unplaced_saturation                  a W, a B and an R handshake in every cycle: the count stops at 65,535
                                     after 21,846 cycles; CLEAR with beats in every cycle restarts it at 3
==================================== =====================================================================

Known failures
--------------

None at present. A case that fails against the specification is marked
``xfail(strict=True)`` in ``axi4/tests/top/test_axi4_top.py`` or
``axi4/tests/reset/test_axi4_reset.py`` (``KNOWN_FAILURES``), with its reason, and listed
here.

Readings of this chapter the model takes where it leaves a choice, for the block's reset:
UNSYNC in REG_STATUS is the state at the start of the read's S1 cycle (as WR_LOST); while
unsynchronised the context of a B or R handshake code has address 0 and beat 0 (no entry was
matched), that of a W handshake code is all 0 (no write known).

Readings of this chapter the model takes where it leaves a choice: the W stage (status
bank, ``fault_o``) works under the enables of the E cycle it takes; the interrupt causes
FAULT and CAPACITY are set in the W cycle, with the sticky bits; SW_TRIGGER acts on the ring
as an E-cycle trigger of its S1 cycle; a beat's record context for the handshake codes of B
and R is the entry matched in its first VALID cycle.

Not covered yet
---------------

* ``DATA_W`` 256 to 1024 and ``HIST_DEPTH`` above 64 are not built by the bench;
  ``USER_W`` > 0 only at ``d32i4``.
* The block's reset during traffic runs at two builds (``d64i4``, ``d32i4``), at five random
  reset points per build and the directed cases; the saturation of the unplaced counter at
  ``d64i4`` only. A reset point has W, B and R beats in flight and up to three waiting
  VALIDs, not every channel's VALID waiting at once.
* ``EARLY_W`` 1 and ``MAX_WR`` / ``MAX_RD`` 2 run in the model's unit tests only.
* ``WR_STAGED_LOCKED`` cannot occur (a valid COMMIT never pends) and CANCEL has nothing to
  cancel: both are only exercised as commands that change nothing.
* Code coverage, formal proofs and mutants are not part of ``test-axi4``.

Every case in the tables runs against the RTL in ``make test-axi4`` (about three minutes on
two cores with the four builds, and under a minute more for the checker-reset bench, whose
builds are the top bench's); the model's unit tests need no simulator.
