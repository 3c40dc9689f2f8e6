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
  written from this specification and the DDR3 standard (JEDEC DDR3 SDRAM Standard), not from the RTL. It keeps absolute nCK times of the latest events instead of
  the design's saturating counters, so a distance is a difference of two times; it steps one
  DFI cycle at a time through decode, mode tracking and every rule, slot by slot, then
  status, history, configuration and the register map (``top.py``).
* A legal-controller model (``legal_ctrl.py``) issues random legal traffic: ACT, RD/RDA,
  WR/WRA with BL8, BC4 fixed and BC4 by A12, PRE, PREA (also to idle banks), REF (postponed
  up to the last legal nCK, pulled in, caught up), REF to several ranks at once,
  MRS changing CL, CWL, AL, BL and nWR, ZQCL (the first after a DRAM reset as tZQinit), ZQCS,
  power-down entry and exit (active and precharged), self-refresh entry and exit, NOPs with
  a chip select low, and garbage on the deselected slots. It keeps its own earliest-issue
  time per bank and rank, set from the standard's command-to-command delays when a command
  is issued (with the tRAS lockout of auto-precharge and the power-down entry delays the
  checker does not check), and issues a command in the nCK it becomes legal often enough
  that every rule is met exactly at its boundary, in every slot. It spaces a WR after a RD
  by the RD's read-to-write term: 2 under BC4 fixed; for a RD chopped on the fly (A12 low) 2
  with ``chopped_rd`` set, else the BL8 term 4 (legal, 2 nCK more than needed); 4 for a BL8.
  A WR's burst term is 2 only under BC4 fixed (a WR chopped on the fly is timed as a BL8, as
  is every RD to PRECHARGE). It counts each rank's
  refresh debt as :doc:`rules` defines it (armed by the first REF, SRX or ACT, a tick per
  tREFI of counted nCK, paused in self-refresh, a tick and a REF in one slot cancelling) and
  never lets it pass 8: now and then it postpones a REF to the last legal nCK (the slot of the
  tick that would take the debt from 8 to 9, the debt then at 8), pulls REFs in (never more
  than 8 ahead), and catches up quickly while the debt is 4 or more. With ``p_violate`` it
  lets commands go one nCK early now and then: violations of one nCK inside realistic
  traffic. Where :doc:`rules` reads the standard leniently (the refresh count only, not the
  longest interval of 9 x tREFI between surrounding REFs after pulled-in ones), the
  controller uses the same reading, so its traffic is legal for the checker but not always
  for a DRAM.
* Directed schedules (``scenarios.py``) put every timing rule at its limit L (no fault)
  and at L - 1 (one fault of that rule, shortfall 1), the earlier event in every slot q of
  its cycle, under the default limits (pairs across cycles), small limits (pairs inside one
  DFI cycle), both lengthened by 0 to PHASES - 1 nCK so that every slot pair (q, p) occurs,
  and the mode variants AL = CL - 1, AL = CL - 2 with BC4 fixed, and BC4 by A12 (a RD at
  the chopped read-to-write limit, a WR timed as BL8). Burst-term cases put every rule with
  BL/2 (tWR at PRE and PREA, tRP at ACT and REF
  after a WRA, tWTR, read to write) at L - 1 and L with bursts chopped on the fly and with BC4
  fixed, the burst in every slot, across DFI cycles and, for the read-to-write turnaround (the
  only one whose limit can be below PHASES: the others are at least WL + 3 nCK), within one
  cycle; with an MRS changing MR0's burst length between the burst and the checked command;
  and, with two ranks, one WR and RD to both ranks whose MR0 differ. Refresh-arming cases open a row after a DRAM reset or after ``rst_ni`` alone and
  never refresh (one fault, in the slot of tick 9, 9 x tREFI after the ACT) or refresh at
  9 x tREFI (none), stay in initialisation (MRS, ZQCL, no ACT) for longer than 9 x tREFI
  (none), and show that an ACT of a rank armed by a REF or an SRX changes nothing. A case may
  start after ``rst_ni`` alone instead of a DRAM reset: the bench then resets the checker
  before it. Each case states its intent; the bench checks the model agrees with it before
  comparing the design.
* The top level commits each case's configuration over the register port, so it runs the
  rule cases under committable sets (``rule_variants(legal=True)``): the same default and
  small sets lengthened by 0 to PHASES - 1 nCK, each limit raised to the standard's nCK floor
  where it was below, tRC raised by whole DFI cycles to tRAS + tRP or more, and CL/CWL pairs
  of the speed bins chosen so that CL - CWL also takes every residue over the shifts. A case
  whose set the validation still rejects (a case-specific limit below a floor, such as tRRD
  1 in the small tFAW case, or CL 16 with CWL 5 of the read-to-write cases with the burst term
  kept across an MRS) runs in the rules bench only, which takes the configuration as a port.
  The tRP cases after an RDA or a WRA keep tRC out of the way with tRAS 1 and tRC = tRP + 1
  (it was tRC 1, which the validation now rejects).
* Refresh-debt schedules (``ddr3_model/refresh.py``) state their intent as the nCK and rank
  of every REFRESH_OWED, worked out by hand from :doc:`rules` (tick k at k x tREFI counted nCK
  after the arming slot, a tick and a REF in one slot cancelling, the fault at the tick that
  takes the debt from 8 to 9); a short, event-ordered count of the debt gives the same lists,
  and the model must agree before the design is compared in every cycle. They cover: 8
  postponed then caught up; the ninth postponed with the REF in the tick's slot, in every
  earlier slot of its cycle and one nCK before (none) and one nCK later or in a later slot of
  the cycle (the fault in the tick's slot, before the REF), the tick in every slot of the DFI
  cycle; the fault once per step from 8 to 9; debt built over gaps each shorter than 9 x tREFI
  (every 5, 8 and 3 x tREFI, and gaps ending between ticks); 8 pulled in, and a ninth (lost
  credit), then tick 17 faults (none with a REF in its slot); debt carried across a
  self-refresh with the part of the interval before the SRE kept, an SRE in a tick's own slot,
  a self-refresh entered with 8 postponed; a COMMIT raising and one lowering tREFI inside an
  interval, with its S1 cycle at the tick's pins cycle (the new tREFI from that tick) and one
  cycle later (from the next tick), and one lowering tREFI while the debt is 8 (it raises
  nothing by itself); a REF with CKE low (``CKE_LOW``, no refresh); several REFs in the
  DFI cycle of a tick, before and after it, at debt 8 and 9; the default tREFI; random REF
  schedules with a short tREFI and at most one self-refresh; with two ranks, per-rank
  debt: one rank refreshed and the other not, both owing in one cycle (the record on rank 0),
  one REF to both ranks paying both ticks, a rank armed by its own ACT, and one rank in
  self-refresh while the other goes on.
* COMMIT-validation cases: every limit at its lowest accepted value (its floor in nCK, 1 for a
  limit the standard gives in ns only, 2 for tRC with tRAS and tRP 1, 4 for tFAW with tRRD 4)
  and one below (its own reason code: 30 to 44 for the floors, the zero code, or 46 and 48 for
  tRC and tFAW); each relation at its boundary both ways at several values; several failing
  rules at once (the lowest code); every CL/CWL pair of the speed bins accepted and the CL just
  below and above each CWL's range, CWL 11 and 12 and CL 15 and 16 rejected; staged writes with
  the COMMIT in the very next cycle, validity flipped by a write to another word of a relation,
  by a dropped write (unmapped offset: the reason stays) and by two writes in a row. Each is
  read back over the register port: commit status and reason, the landed count, the staged and
  active words of the fields it changes (the old set kept on a rejection), the interrupt
  causes.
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
refresh        ``ddr3_top_tb`` with the top bench's       the top bench's three builds,
               harness; plain pytest of the model for     shared with it; the model part
               its cases                                  at PHASES 1, 2, 4, RANKS 1, 2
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
                        (fault in tick 9's slot, once), first-violation order, worked by hand at
                        DDR3-1600K; every directed case hits its rule; the legal
                        controller raises no fault at PHASES 1, 2, 4 and RANKS 1, 2,
                        also with on-the-fly and BC4 fixed bursts and a short tREFI; the
                        burst term (BC4 fixed as 2, a RD chopped on the fly as 2 in read
                        to write, a WR chopped on the fly as BL8, kept across an MRS) of
                        tWTR, read to write, tWR and WRA to ACT; the refresh debt
                        armed by the first ACT after a DRAM reset and after ``rst_ni``, not
                        by an initialisation; validation reasons; history freeze and record;
                        the set the history's trigger takes around a COMMIT (a fault,
                        ``trig_i``, a SW_TRIGGER), worked by hand at PHASES 2
rules: rule_<rule>      one case per rule family (30, the refresh debt armed by the first
                        ACT after a DRAM reset among them): L and L - 1 in every slot pair
                        and variant above, design = model every cycle
rules: burst_term...    every rule with BL/2 (tWR at PRE and PREA, WRA to ACT and to REF,
                        tWTR, read to write) at L - 1 (one fault, shortfall 1) and L (none):
                        WRs chopped by A12 at the BL8 limit, RDs chopped by A12 and BC4
                        fixed at the shorter one, the burst in every slot, across cycles
                        and (read to write) within one; the burst term kept across an
                        MRS to MR0; a WR and a RD to two ranks whose MR0 differ: the
                        fault on the on-the-fly rank alone
rules: refresh_arm...   after ``rst_ni`` alone an ACT and no REF (fault at 9 x tREFI),
                        an ACT and a REF at 9 x tREFI (none), the ACT in every slot; an
                        initialisation of more than 9 x tREFI after a DRAM reset and after
                        ``rst_ni`` (none), after a debt armed by an ACT; a REF or an SRX, an
                        ACT, then the REF at 9 x tREFI or one nCK later; with two ranks, an
                        ACT to rank 1 alone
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
rules: trtw_chop...     the top's on-the-fly read-to-write cases at CL 11 to 14, every
                        slot pair; legal on-the-fly traffic with chopped RDs followed by
                        WRs at the short limit: no fault
rules: commit_under...  limits changed every 500 cycles under legal traffic (stricter,
                        looser): the new set from the next D cycle
rules: random_commands  unconstrained random slots (every encoding, CKE toggles, random
                        chip selects, DRAM resets, random enables and modes)
rules: reset_in_op...   rst_ni twice during legal traffic
rules: perturbed        legal traffic with commands one nCK early
top: identification     identification and parameter words, reset configuration
top: rule_violations    every directed case of the rules bench whose configuration the
                        COMMIT validation accepts, the rule cases under the committable sets
                        (rule, state, burst-term and refresh-arming cases; ``rst_ni`` before
                        those that start from it) through the whole pipeline: the
                        configuration committed over the register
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
top: commit_fault...    a COMMIT clearing or setting RESERVED's enable with its S1 cycle
                        three cycles before to three after an MRS to a reserved register,
                        the MRS in every slot: the fault, ``trig_o`` cycle, counter, sticky
                        bit and record exactly when the set of the MRS's D cycle enables
                        it; ``fault_o`` after a disabling and an enabling COMMIT
top: trtw_chopped...    MR0 on the fly, a RD with A12 low, a WR at RL + 2 + 2 - WL (none)
                        and one nCK sooner (TRTW, shortfall 1); A12 high and BC4 fixed
                        beside it, the WR in every slot after the RD
top: commit_history...  the history takes ``trig_in_en`` and ``freeze_count`` from the set
                        its trigger entry's commands were checked under: ``freeze_count``
                        staged HIST_DEPTH / 2 -> 2 and back, a TCCD fault on the pins of
                        each cycle from X - 3 to X + 3 (X the COMMIT's S1 cycle); ``trig_i``
                        at the same offsets with ``trig_in_en`` staged 1 -> 0, 0 -> 1 and
                        kept 1; a SW_TRIGGER with its S1 cycle X - 2, X - 1, X + 1 or
                        X + 2; each run after a DRAM reset and REARM, RDs every tCCD until
                        the ring freezes; state, valid count, trigger index, every entry
                        and the HIST_FROZEN cycle
top: trig_in_and_time   ``trig_i`` with ``trig_in_en`` off and on, time-base load and
                        atomic reads, SW_TRIGGER
top: reset_in_operation rst_ni during legal traffic; registers after it; design = model
top: no_alarm (reset)   a legal RD right after rst_ni to a bank opened before it, CKE
                        high throughout: no alarm
top: perturbed_traffic  legal traffic with violations of one nCK, three rounds of record,
                        counters, history readout, REARM, CLEAR and W1C
top: cover_points       the cover points below, all hit
refresh: model          plain pytest: every refresh schedule gives exactly its intended
                        REFRESH_OWED slots and ranks (PHASES 1, 2, 4; RANKS 1, 2) under a
                        configuration the validation accepts; the worked examples of
                        :doc:`rules`; every COMMIT case's reason; each floor's own code; the
                        legal controller's debt count equal to the model's, reaching 8 and
                        going below 0, with no fault; 120 random REF schedules per PHASES:
                        the model equal to the event-ordered count
refresh: caught_up      8 postponed then caught up (from tick 9's slot too), no fault; each
                        arming slot of the DFI cycle
refresh: ninth_post...  the ninth postponed: REF in tick 9's slot, in every earlier slot of
                        its cycle, one nCK before (none), one nCK later and in every later
                        slot (fault in the tick's slot, with its record: slot, nCK time,
                        rank, shortfall 0, counter 1), no REF at all; once per step (a fault,
                        two silent ticks, a REF, the next tick faults: counter 2); the tick in
                        every slot
refresh: short_gaps     REFs every 5 x tREFI (fault at 11 x tREFI, in every slot), every 8
                        and 3 x tREFI, gaps ending between ticks
refresh: pulled_in...   8 pulled in then no REF (none up to tick 16, fault at tick 17), a REF
                        in tick 17's slot (none), a ninth pulled in (lost: fault at tick 17)
refresh: debt_across... debt held and the partial interval kept across a self-refresh longer
                        than 5 x tREFI; SRE in a tick's slot; self-refresh entered with 8
                        postponed
refresh: commit_refi    tREFI 40 to 60 and to 24 with the COMMIT inside an interval, at the
                        tick's pins cycle and one cycle later; lowered while the debt is 8
refresh: ref_not...     a REF with CKE low pays nothing (``CKE_LOW`` and the fault at tick 9)
refresh: two_ranks      per-rank debt (RANKS 2 build only): one rank owes, both owe in one
                        cycle, one REF to both, rank 1 armed by its ACT, rank 1 in
                        self-refresh
refresh: same_cycle...  several REFs in the tick's DFI cycle (tRFC 1): at debt 8 every slot
                        before the tick (none), REFs after it (fault); at debt 9 one REF
                        before the tick (fault again) or two (none); the tick in every slot
                        from 1 (PHASES 2 and 4)
refresh: default_refi   tREFI 6,240: the ninth postponed REF one nCK late faults at 56,160
refresh: random_sch...  12 random REF schedules per build (tREFI 4 to 16, REF rates changing
                        every 10 x tREFI, at most one self-refresh), intent from the
                        event-ordered count
refresh: commit_limit.. every limit at its floor (accepted) and one below (its reason, old set
                        kept, staged and active words read back)
refresh: commit_rel...  tRC >= tRAS + tRP, tREFI > tRFC, tXS > tRFC, tFAW >= tRRD at their
                        boundaries both ways; several failing rules (lowest code)
refresh: commit_cl...   every CL/CWL pair of the speed bins accepted, the pairs around them
                        rejected (CL_CWL_PAIR_BAD)
refresh: commit_right.. staged writes and the COMMIT in consecutive cycles: the COMMIT sees
                        the last write
======================= ==================================================================

Cover points
------------

Collected with cocotb-coverage in the top bench (database written to the build folder):

* ``top.rule``: every fault code raised at least once;
* ``top.rule_slot``: fault code x slot of the first violation (informative);
* ``top.command_x_slot``: every decoded command (CKE events and reserved included) in every
  slot of the build;
* ``top.rule_pair``: every timing rule (tRCD to REFRESH_OWED) violated with its earlier
  event in slot q and the violating command in slot p, for every (q, p) of the build;
* ``top.burst_term``: rule with BL/2 (tWR at PRE and at PREA, WRA to ACT and to REF, tWTR,
  read to write) x burst mode
  (chopped on the fly, BC4 fixed) x short or at, across cycles; read to write within one
  cycle (only the short limit of a chopped RD, BC4 fixed or on the fly with A12 low, at
  L - 1 at PHASES 4: with the speed bins' CL/CWL pairs the limit is at least 4); tWTR with the burst term kept across an MRS (BL8 to BC4 fixed and back; the
  read-to-write ones need CL 16 with CWL 5 and run in the rules bench only); tWTR of one WR
  and RD to two ranks, one on the fly and one BC4 fixed (RANKS 2);
* ``top.refresh_arm``: arming event (first ACT, first ACT of rank 1 of two, REF then ACT,
  SRX then ACT, none in an initialisation) x reset (DRAM reset, ``rst_ni`` alone) x outcome
  (fault in tick 9's slot, 9 x tREFI after the arming event, none), every combination the
  cases above make.

``cover_points`` fails if any of them has an empty bin.

Known failures
--------------

A case that fails against the specification stays in the suite, marked
``xfail(strict=True)`` with its reason in the bench's ``KNOWN_FAILURES``, so that the run
shows when it is fixed. None at the last run.

Last run
--------

``pytest ddr3/tests``, two build jobs, on a shared, loaded machine, with the top bench's three
builds of the same sources in the build folder: 309 passed in 8.1 minutes (69 model; 58 refresh
bench: 17 of its model part and 41 over its three builds; 120 rules bench over three builds;
42 top bench over three builds; 20 cases of the top bench's further parameter sets), no known
failure. The refresh bench alone from an empty build folder: 58 passed in 2.4 minutes, its
three builds included.
``trig_o`` followed every violation within 3 cycles (the top and refresh benches fail
otherwise); ``top.rule``, ``top.command_x_slot``, ``top.rule_pair``, ``top.burst_term``
(committable bins) and ``top.refresh_arm`` were full in every top build. The refresh-debt
and COMMIT-validation cases have not been run against the release with the earlier refresh
gap rule and validation.

Line coverage was measured once, outside ``make test``, with Verilator on the (2, 1, 16)
top and (2, 2, 14) rules builds, before that change and before the refresh debt and the
COMMIT floors: 94.8 % of the lines of ``ddr3/rtl`` and
``common/rtl``. The lines not hit are functions evaluated at elaboration, the saturation of
a limit sum, and the pending-commit and CANCEL paths, which a COMMIT that lands at once never
takes. It has not been measured again since.

Not run
-------

* Branch coverage in ``make coverage``, formal properties and mutants of this block.
* Long runs beyond the fixed seeds of the test list.
* The refresh debt at a tREFI above 6,240 nCK (its clock is 16 bits): the cases use 40, 200
  and 6,240.
* Directed refresh cases of two ranks at PHASES 1 only (the refresh bench's RANKS 2 build);
  at PHASES 2 the rules bench's random commands and legal traffic at RANKS 2 compare both
  ranks' debt with the model.
* Pulled-in credit below -3 in random legal traffic: the directed cases reach -8 and lose a
  ninth pulled-in refresh.
