Verification
============

Method
------

* Benches are cocotb 2.1 on Verilator 5.052, run through pytest (``pytest ddr3/tests``, the
  block's part of ``make test``), with cocotb-coverage for the cover points. Every bench is
  built with assertions on and random initial state (``--x-initial unique --x-assign
  unique``, run with ``+verilator+rand+reset+2`` and a fixed seed). The generic build-and-run
  helper is ``common/tests/cmn_runner.py``; builds go to ``build/``.
* Expected values come from the Python reference model in ``ddr3/tests/ddr3_model``,
  written from this specification and the DDR3 standard (JEDEC DDR3 SDRAM Standard,
  JESD79-3), not from the RTL. It keeps absolute nCK times of the latest events instead of
  the design's saturating counters, so a distance is a difference of two times; it steps one
  DFI cycle at a time through decode, mode tracking and every rule, slot by slot, then
  status, history, configuration and the register map (``top.py``).
* A legal-controller model (``legal_ctrl.py``) issues random legal traffic: ACT, RD/RDA,
  WR/WRA with BL8, BC4 fixed and BC4 by A12, PRE, PREA (also to idle banks), REF with
  postponed refreshes up to the last legal nCK (9 x tREFI), REF to several ranks at once,
  MRS changing CL, CWL, AL, BL and nWR, ZQCL (the first after a DRAM reset as tZQinit), ZQCS,
  power-down entry and exit (active and precharged), self-refresh entry and exit, NOPs with
  a chip select low, and garbage on the deselected slots. It keeps its own earliest-issue
  time per bank and rank, set from the standard's command-to-command delays when a command
  is issued (with the tRAS lockout of auto-precharge and the power-down entry delays the
  checker does not check), and issues a command in the nCK it becomes legal often enough
  that every rule is met exactly at its boundary, in every slot. With ``p_violate`` it lets
  commands go one nCK early now and then: violations of one nCK inside realistic traffic.
  Where :doc:`rules` reads the standard leniently (every BC4 burst counts 2 nCK, the
  refresh gap restarts at a self-refresh exit), the controller uses the same reading, so its
  traffic is legal for the checker but not always for a DRAM.
* Directed schedules (``scenarios.py``) put every timing rule at its limit L (no fault)
  and at L - 1 (one fault of that rule, shortfall 1), the earlier event in every slot q of
  its cycle, under the default limits (pairs across cycles), small limits (pairs inside one
  DFI cycle), both lengthened by 0 to PHASES - 1 nCK so that every slot pair (q, p) occurs,
  and the mode variants AL = CL - 1, AL = CL - 2 with BC4 fixed, and BC4 by A12. Each case
  states its intent; the bench checks the model agrees with it before comparing the design.
* Every bench has a cycle watchdog, asserts reset in operation, drives bad input, and
  compares the design with the model in every cycle.

Benches and builds
------------------

============== ========================================== ===============================
bench          top                                        builds (PHASES, RANKS, ROW_W)
============== ========================================== ===============================
model          plain pytest, no simulator                 PHASES 1, 2, 4; RANKS 1, 2
rules          ``ddr3_rules_tb``: tap, decode, mode and   (1, 1, 16), (2, 2, 14),
               rules; the configuration as a port         (4, 1, 16)
top            ``ddr3_top_tb``: ``ddr3_timing_checker``   (2, 1, 16) HIST_DEPTH 64,
               with the slot struct of the build          (1, 2, 15) HIST_DEPTH 16,
                                                          (4, 1, 16) HIST_DEPTH 64
============== ========================================== ===============================

The rules bench compares, every E cycle, the fault vector, the first violation (code, rank,
bank, command, slot, address, shortfall) and every decoded slot of ``ddr3_cmd_t``. The top
bench compares every cycle ``trig_o``, ``fault_o``, ``irq_o``, ``slv_gnt_o`` and every
response (``rvalid``, ``rdata``, ``id``, ``err``), and measures the latency of ``trig_o``
from the violating command's DFI cycle on every violation (at most 3).

Test list
---------

======================= ==================================================================
bench / case            what
======================= ==================================================================
model                   truth table, burst chop by mode, CKE events, MR0/MR2 fields,
                        reserved MRS cases and their legal neighbours; tRCD with and
                        without posted CAS, RDA and WRA to ACT (tDAL), WR to RD, RD to
                        WR, WR to PRE, tFAW, refresh postponed 8 times (legal) and 9
                        (fault, once per gap), first-violation order, worked by hand at
                        DDR3-1600K; every directed case hits its rule; the legal
                        controller raises no fault at PHASES 1, 2, 4 and RANKS 1, 2;
                        validation reasons; history freeze and record
rules: rule_<rule>      one case per rule family (29): L and L - 1 in every slot pair and
                        variant above, design = model every cycle
rules: state_and_mode   ACT to an open bank, RD/WR to closed and auto-precharging banks,
                        REF/MRS/ZQ with a bank open, every reserved MRS case in every
                        slot and its legal neighbours, commands with CKE low and with CKE
                        falling, active power-down, self-refresh with tXS and tXSDLL, MRS
                        changing CL and CWL (read-to-write limit at L and L - 1); with two
                        ranks: rank 1 busy in the slots where rank 0 enters and leaves
                        power-down and self-refresh, ACTs of two ranks 1 nCK apart, tRRD
                        and tRFC per rank, a REF to both ranks with a bank of rank 1 open
rules: legal_traffic    three configurations (default, short limits with AL = CL - 1,
                        CL 6/CWL 5 with on-the-fly bursts), 5,000 to 12,000 cycles each:
                        no fault
rules: commit_under...  limits changed every 500 cycles under legal traffic (stricter,
                        looser): the new set from the next D cycle
rules: random_commands  unconstrained random slots (every encoding, CKE toggles, random
                        chip selects, DRAM resets, random enables and modes)
rules: reset_in_op...   rst_ni twice during legal traffic
rules: perturbed        legal traffic with commands one nCK early
top: identification     identification and parameter words, reset configuration
top: rule_violations    every directed case of the rules bench and the state cases through
                        the whole pipeline: the configuration committed over the register
                        port, ``trig_o`` within 3 cycles, the first-violation record
                        (info, address, shortfall, 64-bit nCK time), sticky bits, the
                        code's counter and ``REG_STATUS`` read back, then CLEAR
top: legal_traffic...   long legal traffic: no fault, no ``trig_o``; SW_TRIGGER, the
                        frozen history read back entry by entry
top: history_freeze...  a violation freezes the history after ``freeze_count`` entries;
                        read while recording, beyond the valid entries, unmapped reads in
                        every region, writes to unmapped, read-only, active and history
                        addresses and bad command codes, the slave error log, CANCEL with
                        nothing pending, REARM, CLEAR
top: commit_validation  every rejection reason, each limit zero in turn, the lowest
                        reason of several (active copy unchanged, staged copy as written),
                        CLEAR of the reject error; COMMITs of new limits under legal traffic
top: commit_boundary    a COMMIT raising tRCD with its S1 cycle two cycles before to two
                        cycles after the RD of an ACT-RD pair: the RD is checked under the
                        set active in its D cycle
top: trig_in_and_time   ``trig_i`` with ``trig_in_en`` off and on, time-base load and
                        atomic reads, SW_TRIGGER
top: reset_in_operation rst_ni during legal traffic; registers after it; design = model
top: no_alarm (reset)   a legal RD right after rst_ni to a bank opened before it, CKE
                        high throughout: no alarm
top: perturbed_traffic  legal traffic with violations of one nCK, three rounds of record,
                        counters, history readout, REARM, CLEAR and W1C
top: cover_points       the cover points below, all hit
======================= ==================================================================

Cover points
------------

Collected with cocotb-coverage in the top bench (database written to the build folder):

* ``top.rule``: every fault code raised at least once;
* ``top.rule_slot``: fault code x slot of the first violation (informative);
* ``top.command_x_slot``: every decoded command (CKE events and reserved included) in every
  slot of the build;
* ``top.rule_pair``: every timing rule (tRCD to REFRESH_OWED) violated with its earlier
  event in slot q and the violating command in slot p, for every (q, p) of the build.

``cover_points`` fails if any of them has an empty bin.

Known failures
--------------

A case that fails against the specification stays in the suite, marked
``xfail(strict=True)`` with its reason in the bench's ``KNOWN_FAILURES``, so that the run
shows when it is fixed. None at the last run.

Last run
--------

``pytest ddr3/tests`` from empty build folders, two build jobs: 181 passed (43 model, 105
rules bench over three builds, 33 top bench over three builds), no known failure, in 4 to 5
minutes (the six builds take about 3 of them). ``trig_o`` followed every violation in
N + 3, the specification's figure; ``top.rule``, ``top.command_x_slot`` and
``top.rule_pair`` were full in every top build.

Line coverage was measured once, outside ``make test``, with Verilator on the (2, 1, 16)
top and (2, 2, 14) rules builds: 94.8 % of the lines of ``ddr3/rtl`` and ``common/rtl``.
The lines not hit are functions evaluated at elaboration, the saturation of a limit sum,
and the pending-commit and CANCEL paths, which a COMMIT that lands at once never takes.

Not run
-------

* Branch coverage in ``make coverage``, formal properties and mutants of this block.
* Long runs beyond the fixed seeds of the test list.
