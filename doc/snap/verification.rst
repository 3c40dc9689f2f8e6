Verification
============

The block is verified against a Python reference model written from this specification
(:doc:`chain`, :doc:`ctrl`, :doc:`registers`), not from the RTL. Every expected value comes
from the model or from a case worked out by hand, never from the design. ``make test-snap``
runs ``python -m pytest -q snap/tests``: the model's unit tests, the segment bench, the
controller bench on two builds, and the top-level benches on four builds, 90 cases of which
3 are known failures (about four minutes on two cores from a clean build folder on a loaded
machine, about a minute with the builds in place).

Method
------

::

   per-cycle random data_i ──┬──────────────────────────► snap_chain (Verilator)
   trig_i pulses              │                               │ trig_o fault_o irq_o
   register accesses ─────────┤                               │ slv_gnt_o slv_rsp_o
                              └──► Block model (chain as ──► compared in every cycle
                                   built, controller, memory)

* Every segment's ``data_i`` takes a new random value in every cycle, and the bench keeps
  the values per cycle. A capture one cycle early or late reads back as another cycle's
  data, so the bench finds, from the words read over the slave, which cycle each segment
  took and checks it against the specified one.
* The bench drives inputs at the falling edge and compares ``trig_o``, ``fault_o``,
  ``irq_o``, ``slv_gnt_o`` and every response (data, ``err``, ``id``, read latency 4) with
  the model in every cycle. Status, counters, first-violation record, commit status, error
  log and every word of the snapshot memory are therefore checked through the register port,
  bit for bit.
* A few register values are not fixed by this specification in some cycles; the bench then
  checks ``rvalid``, ``err`` and ``id`` and not the data, and counts the reads: the geometry
  words (``REG_SNAP_GEOM``, ``REG_DUMP_BEATS``) until ``SEGMENTS + 1`` cycles after a
  landing, ``REG_SEL_READBACK`` during a select pass, ``REG_DUMP_CYCLES`` during a dump,
  ``REG_CHAIN_LEN`` during a test.
* Assertions on (``--assert``), random initial state (``--x-initial unique --x-assign
  unique``, ``+verilator+rand+reset+2``), fixed seeds, a cycle watchdog in every bench.
  ``clk_i`` and ``rst_ni`` are driven low at time 0, before the first edge.

Reference model (``snap/tests/snap_model/``)
--------------------------------------------

============== ===============================================================================
file           content
============== ===============================================================================
``defs.py``    parameters and derived values (``RW``, ``P``, ``Z``, ``B``, ``CAP_LAT``,
               ``DUMP_CYCLES``, the done cycle), codes, register map, configuration words,
               COMMIT validation
``chain.py``   the chain as built, stream level (select pass and readback, the dump stream of
               the selected records, head zeros after them; flops added on its return
               path); the token; a flop-level model of
               one ``snap_seg`` (tap, select bit, register ``R`` with its known bits, output
               stage, token stage, capture countdown) and a chain of them
``block.py``   the whole block per cycle: trigger sources and accept, missed and refused
               triggers, busy windows, capture cycle and time, header check positions and
               cycles, the abandon of a dump not all back by t + B + 80 (words received,
               expected segment, BAD), slots, ring and stop, header line, periodic timer,
               REARM, chain test,
               commit shadow, status bank, interrupts, slave error log, time base and
               latches, every register; the token and head schedule of every pass
============== ===============================================================================

Unit tests of the model (``snap/tests/test_model.py``)
------------------------------------------------------

======================================= =========================================================
test                                    checks
======================================= =========================================================
flop_chain_matches_stream (x 9)         a chain of flop-level segments driven by the token
                                        schedule of :doc:`chain` (capture token in A + 1, B DUMP
                                        tokens, head zeros) captures in one cycle, data_i of
                                        A + N; gives B beats with no bubble, the last at
                                        t + B + N + 1; and its words equal the stream model's;
                                        three builds, masks of one, all and random segments
flop_select_pass (x 3)                  SELECT tokens: every segment ends with its mask bit, the
                                        old bits come back segment 0 first, the last in L + 2N + 2
formulas_at_defaults                    CAP_LAT 17, B 192, DUMP_CYCLES 210, done T + 230, P 48,
                                        Z 13, 19 slots, a header word
validation_reasons                      reasons 1 to 3, the lowest first
block_capture_and_ring                  20 snapshots: capture cycle, done cycle, slot 13 n, the
                                        20th at line 0, held 19
block_missed_and_refused                triggers in A + 1 and in the done cycle missed, the next
                                        accepted
block_landing_gate                      a trigger missed in a landing cycle L, ``fault_en`` 0xF
                                        staged to 0xB: counted, ``trig_o`` in L + 2, ``fault_o``
                                        low; 0xB staged to 0xF: not counted
======================================= =========================================================

Segment bench (``snap/tests/seg/``)
-----------------------------------

Three ``snap_seg`` builds side by side (1 bit at ``CHAIN_W`` 1, 33 bits at 8, 512 bits at
32), each driven with its own token stream against the flop-level model; ``ctl_o`` and
``chain_o`` compared in every cycle (``chain_o`` on the bits the model knows: data flops are
not reset).

======================== =====================================================================
case                     checks
======================== =====================================================================
reset_values             idle token out, every segment selected after reset
select_bypass_header     select passes, captures, dumps of 1 to 600 beats: header word
                         (SEG_ID, SEG_W, marker 0x5A), then the data of the cycle before the
                         capture, zeros above SEG_W; unselected segments bypass in DUMP
capture_countdown        capture tokens with counts 0 to 31 and every mode field, each
                         followed by a dump
random_tokens            every token kind at random: SELECT, DUMP at every lane count, TEST
                         (bypass), mode 3 (nothing), tokens without shift
reset_in_operation       ``rst_ni`` in the middle of passes, six times
======================== =====================================================================

Controller bench (``snap/tests/ctrl/``)
---------------------------------------

``snap_ctrl`` alone, two builds: ``s4w4`` (4 expected segments of 12, 40, 3 and 64 bits,
``CHAIN_W`` 4, 64 words; every case below) and ``s2w8`` (2 segments of 64 bits, ``CHAIN_W``
8, 128 words; the cases marked s2w8); the bench plays the chain with flop-level segment models on the chain ports. Besides the
block model's outputs and responses, ``chain_ctl_o`` and ``chain_head_o`` are checked in
every cycle against the token schedule of each pass: the capture token in A + 1 with
``cnt = SEGMENTS - 1``, B DUMP tokens from A + N + 1 with the active ``lanes_log2`` and head
zeros, SELECT tokens from L + 1 with mask bit k on head beat k, TEST tokens in Y + 1 and
Y + 2 with the complement of the marker, then the marker; no token with ``shift`` or ``cap``
in any other cycle.

======================== =====================================================================
case                     checks
======================== =====================================================================
capture_strobe_and_dump  trig_i and SW_TRIGGER: capture token, dump tokens, memory words
integrity_check          the bench's chain has segment 1 at 72 bits and segment 3 with another
                         id: CHAIN_BROKEN positions and counts worked out by hand for five
                         masks (all: segment 1 at word 2, 3 mismatches; 0 and 3: segment 3 at
                         word 2; 1 and 2: words 0 and 3; 0 and 2, 0 alone: none)
header_corruption        single dump beats inverted on the tail: the marker nibble and the id
                         field of segment 0's header (CHAIN_BROKEN at word 0), a data nibble
                         (none, the word stored as it came), the SEG_W field of segment 1's
                         header (word 2), the id of segment 3's (word 7)
select_and_lanes         masks of one, all and random segments at 4, 2 and 1 lanes; readback;
                         an empty mask rejected
chain_test_tokens        two tests: F = SEGMENTS, returned, pattern good, TEST_DONE
chain_test_not_returned  returned token wire broken: the test ends at t + 80, not returned,
                         F = 0, CHAIN_LENGTH; lane 0 of the returned beats inverted: pattern
                         bad, CHAIN_LENGTH
select_not_returned      returned token wire broken in a select pass: watchdog in L + 2N + 80,
                         CHAIN_LENGTH (0, 0); the next passes work
abandoned_dump           returned token wire broken after 0 and 21 beats: CHAIN_BROKEN with
                         the expected segment and the words received (0 and 2), seen 0, the
                         header line BAD, the controller idle again (registers read after the
                         abandon; this specification fixes no cycle for its header write)
memory_ring_and_stop     4 slots of 4 lines: ring wrap, stop mode refusing (TRIG_FULL),
                         REARM, a smaller mask emptying the memory
counter_saturation       periodic timer at period 1 in stop mode: TRIG_FULL's counter stops
                         at 0xFFFF after about 66,000 refused triggers; CLEAR restarts it
random_traffic           20,000 cycles: random triggers, commits (some invalid, some
                         cancelled), reads, REARM, CLEAR, tests, W1C writes; every new
                         snapshot read back at once
reset_in_operation       ``rst_ni`` during a dump, a select pass and a test
abandon_slow_return      s2w8 too. The chain's return path made ``D`` flop stages long (the
                         segments' stages included; the bench adds ``D - SEGMENTS`` flops on
                         the returned token and the tail), ``D`` = 80 to 92, so that every
                         dump is abandoned at a different point of its words; at s2w8 this
                         takes in the abandon of a word that completes as the fourth of a
                         line. Per ``D``: compared with the model in every cycle but the
                         abandon's window (the abandon cycle - 2 to + 12, or to the last
                         late beat); after it the controller is idle with the model (pins,
                         ``REG_STATUS``, bookkeeping registers), CHAIN_BROKEN counted once
                         with the expected segment, the words received and seen 0, the
                         header line in memory with BAD and its other fields, the received
                         words in memory; then the path is restored and a later trigger is
                         accepted and its snapshot read back bit-exact; no assertion fires.
                         The record and the received words may also be those of an abandon
                         one cycle early (the open question of the abandon cycle, case
                         abandon_cycle); return paths whose outcome also depends on the
                         header walk (abandon_record_end) are left to that case
abandon_record_end       s2w8 only; known failure. As abandon_slow_return for the ``D`` of 80
                         to 92 with which a record's last word completes in t + B + 78 or
                         t + B + 79 (s2w8: 89, 90): the record names the next selected
                         segment, every word of the previous record having come
abandon_cycle            s2w8 too; known failure. The abandon at the text's t + B + 80,
                         every value compared: ``D`` = 77, 78, 79 (last beat in t + B + 78,
                         79, 80: each completes) and the ``D`` of 80 to 92 whose received
                         words change when the abandon is one cycle earlier
======================== =====================================================================

Where this specification leaves the abandon open, the benches do not compare: the cycle of
the abandoned dump's header write and done cycle (the model puts it two cycles after the
abandon), the first-violation time of the abandon record, ``REG_DUMP_CYCLES`` after an
abandoned dump (no measurement is specified; the model keeps no value), the payload words not
received, and the words past ``P`` of a line the abandon did not reach. The model reads
"the words received" as the words whose last beat was in the tail flop before the abandon
cycle (a word that completes in the abandon cycle is not written, so not received), and "the
expected segment" as the one whose record holds the first word not received. A trigger
accepted while late beats of an abandoned dump still come back is not run: the benches wait
for the last late beat first.

Top-level benches (``snap/tests/top/``)
---------------------------------------

Builds of ``snap_chain`` (SEGMENTS, CHAIN_W, widths, SNAP_WORDS):

* ``d16x64``: 16 segments of 64 bits, ``CHAIN_W`` 8, 1,024 words (one ``fakeram_256x128``),
  every case below;
* ``mix5w1``: 5 segments of 1, 33, 64, 7 and 100 bits, ``CHAIN_W`` 1, 128 words (flops);
* ``mix6w32``: 6 segments of 512, 5, 32, 31, 96 and 1 bits, ``CHAIN_W`` 32, 256 words (one
  ``fakeram7_64x256``);

the last two run the cases marked S.

====================== == =====================================================================
case                   S  checks
====================== == =====================================================================
identification         S  magic, version, parameter and table words, both configuration
                          copies; unmapped reads (``err``), the window before any snapshot
                          (RD_HIST_RANGE), writes to read-only, unmapped and active words,
                          the window and bad command codes, the error log, CLEAR
capture_trig_in        S  reset configuration, trig_i: capture cycle, ``REG_DUMP_CYCLES``,
                          done cycle (``irq_o`` of SNAP_DONE), slot words
capture_sw_trigger        the same for SW_TRIGGER (capture ``SEGMENTS`` after its S1 cycle)
select_masks           S  masks of one segment (first, last, random), all, four random;
                          an empty mask rejected (SELECT_EMPTY), the old one kept
chain_w_lanes          S  every lane count from CHAIN_W down to 1 (beats and dump length);
                          ``chain_w`` 0, 3, 5, 63 and 2 x CHAIN_W rejected (CHAIN_W_BAD)
trigger_during_dump    S  triggers in A + 1, inside, in the done cycle and a SW_TRIGGER
                          during the dump: missed (TRIG_MISSED, the sources in the record),
                          ``trig_o``; the one after the done cycle taken; every slot intact
triggers_during_passes S  triggers seen in a landing cycle, across a select pass (to its last
                          cycle L + 2N + 2; the next one taken), in a test's start cycle and
                          during the test: missed; trig_i high for 300 cycles: one snapshot
                          per busy window, the other cycles missed
stop_when_full         S  stop mode fills every slot, MEM_FULL, triggers refused (TRIG_FULL),
                          REARM makes room
ring_mode              S  slots + 3 snapshots: wrap to line 0, held at the slots that fit,
                          each slot's newest snapshot read back
periodic_timer            fires at L + k x period and at R + period after a REARM; a period
                          shorter than a snapshot misses; period 0 rejected (PERIOD_ZERO)
periodic_priority         ring mode, period 1 and period 2N + B + 6 (every fire in the first
                          idle cycle): a REARM, a chain test and a COMMIT that switches the
                          timer off are each served, the fire of their cycle missed
sources_and_enables       trig_i ignored with ``trig_in_en`` clear; trig_i and SW_TRIGGER in
                          one cycle: one trigger of source TRIG_IN
reads_during_dump         window reads during a dump: RD_HIST_RUNNING; status served;
                          beyond ``valid``: RD_HIST_RANGE; the error log
commit_pending            COMMIT during a dump pending, lands in the first idle cycle; staged
                          write while pending dropped (WR_STAGED_LOCKED); CANCEL
landing_missed_trigger    from reset, CLEAR, ``fault_en`` 0xF staged to 0xB and 0xB to 0xF,
                          the COMMIT landing in its S1 cycle L, trig_i seen in L - 2 to L + 2:
                          the trigger missed in L is decided under the copy active in L (0xF:
                          REG_FAULT_COUNT2 1, sticky bit 2, record code 2 seen 1, ``trig_o``
                          in L + 2, ``fault_o`` low under 0xB; 0xB: none of these), the others
                          accepted; then with a new mask too: those missed in the select pass
                          under the landed copy; registers, ``trig_o`` and ``fault_o`` in
                          L - 3 to L + 8 against values worked out by hand
pending_missed_trigger    the same with the COMMIT written during a dump, pending, landing in
                          the first idle cycle L: the triggers seen in L - 2, L - 1 (the
                          dump's last cycles) and L decided under the old copy, ``fault_o``
                          high in L + 1 and low from L + 2 when 0xB lands; L + 1 and L + 2
                          accepted
fault_pin_at_landing      TRIG_MISSED's sticky bit set: a COMMIT landing in X that disables
                          it leaves ``fault_o`` high in X + 1 and low from X + 2; one that
                          enables it again, low in X + 1 and high from X + 2
chain_test             S  F = SEGMENTS; a test queued during a dump; a second write ignored
rearm_clear_time          REARM queued during a dump, applied after it; time-base load seen in
                          the next header; CLEAR
reset_in_operation     S  ``rst_ni`` in a dump and in a select pass: segments selected again,
                          memory empty, snapshots after it
random_traffic         S  30 snapshot times of random triggers (trig_i, SW_TRIGGER, timer),
                          commits (masks, lanes, modes, periods, invalid ones), reads of every
                          register and of the window, REARM, CLEAR, chain tests, W1C writes;
                          every new snapshot read back at once
power_up_second_seed      capture_trig_in from a second random initial state
====================== == =====================================================================

Chains built wrongly on purpose (``snap_broken_tb``): one expected table (5 segments of 8,
40, 16, 24 and 12 bits, ids 0x31 to 0x35, ``CHAIN_W`` 4, 64 words) and six chains built
from ``snap_ctrl`` and ``snap_seg`` by hand (``snap_tb_chain``). Records are 2, 3, 2, 2 and
2 words at payload offsets 0, 2, 5, 7 and 9. With every segment selected, worked out by
hand:

=========================== ==================== ============== ======= =====================
chain as built              first CHAIN_BROKEN   mismatches     BAD     chain test F
=========================== ==================== ============== ======= =====================
correct                     none                 0              0       5
segment 2 missing           segment 2, word 5    3              1       4 (CHAIN_LENGTH)
segments 1 and 3 swapped    segment 1, word 2    3              1       5
segment 2 at 20 bits        segment 2, word 5    1              1       5
segment 2 at 48 bits        segment 2, word 5    3              1       5
one segment more (20 bits)  none                 0              0       6 (CHAIN_LENGTH)
at the head
=========================== ==================== ============== ======= =====================

Each variant then runs three select passes with random masks and a snapshot after each, on
the chain as built (the model shifts the select bits through the chain that exists), every
output and word against the model; the missing segment's dump is one cycle shorter, the
longer chain's one cycle longer. In the longer chain segment 0 is one place past
``SEGMENTS`` and captures one cycle later; its words read back are those of that cycle, and
its extra record lies beyond the ``P`` words the controller takes.

Figures
-------

The benches print their figures as ``[make test] snap_chain top bench, <build> <case>: ...``
lines (``... ctrl bench`` for the controller bench), and a case that measures a figure fails
when it writes none or misses the specification.

====================================== ============================= ==========================
figure                                 specified                     measured by
====================================== ============================= ==========================
capture cycle after trig_i high in T   T + CAP_LAT (17 at d16x64)    capture_trig_in, from the
                                                                     words read back
capture after a SW_TRIGGER's S1 cycle  SEGMENTS                      capture_sw_trigger
dump length (``REG_DUMP_CYCLES``)      B + SEGMENTS + 2              every snapshot
trigger to done (``irq_o`` - 1)        2 x SEGMENTS + B + 6          capture_trig_in
missed triggers                        A + 1 to the done cycle       trigger_during_dump
CHAIN_BROKEN position, chain length    the table above               broken chains
====================================== ============================= ==========================

Planted faults
--------------

Run by hand, not part of ``make test``: the benches take another file list from
``SNAP_RTL_F``, so a copy of the RTL with one line changed can be run against them. Four
one-line faults were run against the segment and controller benches:

================================================ ============================================
fault                                            result
================================================ ============================================
capture count ``SEGMENTS - 2`` (capture early)   caught, 10 cases fail
slot fit ``>`` made ``>=`` (one slot fewer)      caught, 3 cases fail
select readback from ``chain_i`` not ``sel_q``   caught, 3 cases fail
header check without the marker byte             missed until header_corruption was added;
                                                 now caught by it
================================================ ============================================

Known failures
--------------

A case that fails against the specification is marked ``xfail(strict=True)`` in its
bench's pytest file (``KNOWN_FAILURES``), with its reason, and listed here. Three, all in the
controller bench (``snap/tests/ctrl/test_snap_ctrl.py``):

=================================== ==========================================================
case                                reason
=================================== ==========================================================
``abandon_cycle`` (s4w4 and s2w8)   the RTL abandons a dump in cycle t + B + 79 where the
                                    watchdog's text abandons a payload not all back by
                                    t + B + 80
``abandon_record_end`` (s2w8)       a record that ends in the cycle before the abandon makes
                                    the CHAIN_BROKEN record name that record's segment, not
                                    the next selected one
=================================== ==========================================================

Readings the model takes where this specification leaves a choice: a landing and an
applied REARM in one cycle load the periodic timer from the landing copy; a CHAIN_BROKEN of
an abandoned dump is checked in the registers only.

Not covered
-----------

* Counter saturation is tested for TRIG_FULL only (controller bench); the sequence number's
  wrap at 65,536 snapshots and ``REG_DUMP_CYCLES`` saturation (out of reach: no legal dump
  is that long) are not tested.
* The abandon's cycle timing is not tested (not specified); a chain longer than
  ``SEGMENTS`` by more than one segment is not built.
* Builds with 32 segments, ``SNAP_WORDS`` above 1,024 and ``CHAIN_W`` 2 and 16 at the top
  are not simulated (``make elab`` reads them).
* Code coverage, formal proofs and mutants are not part of ``test-snap``.
