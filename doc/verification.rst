Verification plan
=================

Method
------

* Benches are cocotb 2.1 on Verilator 5.052, run through pytest (``make test``), with
  cocotb-coverage for the cover points. Every bench is built with assertions on and random
  initial state (``--x-initial unique --x-assign unique``, run with
  ``+verilator+rand+reset+2`` and a fixed seed).
* Expected values come from the Python reference model in ``tests/sp_model``, written from
  this specification by engineers other than the RTL designers. The model is cycle-based: one
  call per E cycle, unit by unit in the order tap, checkers, sequencer, trace buffer, shadow.
* Every bench drives bad input (each fault kind, illegal configurations, bad slave
  accesses) and asserts reset in operation at least once, and runs random traffic on fixed
  seeds. A bench has a cycle watchdog: a run that does not finish in its cycle budget fails.
* The tests of a unit are never written by its designer.

Test list
---------

================== ====================================================================
bench              cases
================== ====================================================================
tap                window edges (low, high, low = high, empty window, full range);
                   responses inheriting their read's window bit with out-of-order
                   responses; a window change in the grant's E cycle; a grant and another
                   id's response in one cycle; random traffic against the model every
                   cycle; reset in operation; random initial state
checker bank       every corner case of :doc:`checkers`, each enable off, the
                   window-scoped history (with the request's and the cycle's window bits
                   apart); a wait running past a lowered limit; a write withdrawn before
                   its grant; three builds (defaults, 4/4, and the minimum 1/1 with
                   MAX_GNT_LAT 1); random legal traffic with injected faults of
                   each kind, fault vector, counters, sticky bits and first-fault record
                   compared with the model every cycle; reset in operation; the
                   first-fault record's response fields: RAW_MISMATCH with the newest
                   matching write at every age 0 .. WR_TRACK-1 and older matches behind
                   it, ORPHAN_RSP (``rsp_hit`` 0), a request fault and a response fault
                   in one cycle, a request fault with no response, with an unchecked
                   response and with a matching one (fields of clear flags 0), an id
                   reuse overwriting the entry's address, expectation and age, CLEAR in
                   a fault cycle; ``ts_i`` driven with all 64 bits; ``raw_win_only`` and
                   the window changed between writes (a filtered-out write to an address
                   with an entry still enters, one to an address without stays out), and
                   random legal traffic with frequent filter changes and stale answers
shadow + sequencer commit while stage 2 is matched (lands within one cycle of the return to
                   stage 0, by fire and by timeout); commit while idle; landing cycle in
                   which the old configuration fires; commit while disarmed; each
                   rejection reason (active unchanged, staged kept); staged writes while
                   pending; cancel; trigger on the first cycle after arming; repeat 1, 2
                   and the maximum, consecutive and not; timeouts; invert; ``trig_i``;
                   COMMIT and CANCEL in one cycle; a staged write in the COMMIT cycle,
                   valid or rejected;
                   ARM, DISARM and CLEAR in a fire cycle;
                   software trigger; several fires in one arming; random configurations
                   and commits with random traffic, every fire and state against the
                   model, commit latency measured on every commit; the landed-commit
                   counter's saturation at 0xFFFF
trace buffer       P = 0, 1, TRACE_DEPTH/2, TRACE_DEPTH; early triggers; wrap; a trigger
                   into a full ring at depth 1024 on the four macro banks; the automatic
                   stop; the three capture modes; DISARM in PRE and POST; ARM with reads
                   in flight (the bank pins watched every cycle); fires in POST; the
                   timestamp (``ts_i`` from a counting time, loads across the record
                   field's wrap, a carry into the high word and the wrap of the 64-bit
                   time); read data held until the next read, through capture
                   writes, ARM and DISARM; readout of every record against the model;
                   reset in operation; random initial state; three builds: depth 16
                   (array of flops), 64 (one macro, upper address bits tied to 0) and
                   1024 (four macro banks), the macro pins watched every cycle
top                register map (every register, access kinds, every slave error case);
                   the whole block against the whole-block model with random traffic and
                   injected faults; readout of every capture bit-exact; the three targets
                   measured on every cycle, fire and commit; the four corner cases of the
                   requirements, each its own test: a commit while stage 2 is matched, a
                   trigger on the first cycle after arming, a pre-trigger count equal to the
                   depth across a wrap, an id reused the cycle after its response alongside
                   a trigger in the same cycle as a readout request; rejected commits leave
                   the old configuration working; AUTO_ARM capture of the first fault after
                   reset; reset in operation; readout of every capture kind (modes 1 and 2,
                   early trigger, fires in POST, DISARM in PRE and POST); trace reads in
                   PRE, in POST and at the entry into DONE; each interrupt cause, with a
                   W1C in the cycle of an event; sticky W1C; ``fault_o``; the first-fault
                   record; the landing cycle evaluated wholly under the old settings; good
                   command codes log nothing and bad ones (0, 7 to 15, and codes whose low
                   bits are good) are logged; a request while the grant is low at reset
                   release; the slave error count's saturation; capture mode 2 keeping
                   fault cycles outside the window; REQ_UNSTABLE raising the FAULT cause;
                   the stale read: two writes to one address, a read granted after both,
                   the memory returning the older data: RAW_MISMATCH fires, the trigger
                   record read out of the ring, the first-fault registers give the read's
                   address and id, the newest write's data as expected, the older data as
                   returned, the age (every age 0 .. WR_TRACK-1) and the time; a read
                   whose matching write was pushed out of the history (no fault); an
                   orphan response (``rsp_hit`` 0, read address 0) and every first-fault
                   register 0 after CLEAR; time-base loads near 2**28, 2**32 and 2**64
                   (wrap to 0); the atomic read across a low-word carry, and of the
                   trigger time across a later fire; trigger, first-fault and slave-error
                   times in full; a capture across the record field's wrap whose full
                   record times are rebuilt from the trigger time (and, without a
                   trigger, from the time read in DONE) bit-exact; the package's register
                   field positions against the register map; REG_TIME_LOAD_LO: every
                   written value read back, reads, writes to every other kind of register
                   and REG_TIME_LOAD_HI loads leave it, a load with the low word written in
                   the cycle before and in the cycle after, 0 after reset; a time-base
                   load in a running mode-0 capture between two fires: no record lost, the
                   loaded time's low bits from the cycle after the load's S1 cycle on,
                   readout bit-exact, full record times rebuilt on each side of the load;
                   a build at TRACE_DEPTH 64 (one macro, its pins watched every cycle:
                   words 64 to 255 never accessed): captures of a fault, a software and a
                   write trigger read out bit-exact, the end of the trace window, and a
                   pre-trigger count equal to the depth across a wrap; a COMMIT that sets
                   ``raw_win_only`` or moves the window between two writes to one address:
                   the newest write's data raises no fault, the older data is
                   RAW_MISMATCH with its record; random traffic with COMMITs changing the
                   filter and stale answers, every fault against the model
================== ====================================================================

Cover points
------------

* every fault kind raised, alone and with another in the same cycle (OUTSTANDING_OVF alone
  needs OUTSTANDING < 2**ID_W, ID_REUSE alone needs OUTSTANDING >= 2: builds without them
  exclude those bins);
* a write-history hit at every age 0 .. WR_TRACK-1, and a miss;
* a granted write entering the history with the filter off, by the window, by its address's
  entry, and one left out (checker bank and top);
* a first-fault record of RAW_MISMATCH at every age 0 .. WR_TRACK-1 (checker bank and top);
  a first-fault record with no response, an orphan, an unchecked and an expected response;
* an id reused in the response's cycle and in the cycle after;
* every sequencer stage reached; fire by the last stage, by software, on the first armed
  cycle; timeout in every stage; consecutive restart;
* every rejection reason; commit while stage k for every k; commit while disarmed; cancel;
  staged write while pending; staged write in a rejected COMMIT cycle;
* every capture state; each capture mode; P = 0, 1, TRACE_DEPTH; early trigger; wrap;
* a time-base load near each wrap: the record field's (2**28), the low word's (2**32) and the
  64-bit time's (trace buffer and top);
* every slave error cause.

Coverage
--------

``make coverage`` runs every bench of ``make test`` again, built with Verilator's line and
user coverage (``--coverage-line --coverage-user``) into a build root of its own, one pytest
per bench folder in parallel, and merges the runs with ``verilator_coverage``. It prints, for
the whole block and for each file of the RTL file list:

* lines: the source lines of Verilator's line and branch points, a line hit when any point
  that spans it is hit;
* branch arms: both arms of every ``if`` (a missing ``else`` is an arm), both arms of every
  ``?:``, every ``case`` item and every ``else if`` arm. An arm of a module built in several
  parameter sets or instances counts once, hit when any of them hits it.

It fails below 90% of the lines or of the branch arms, for the block or for any file, on a
failing test, and on a run that left no coverage data. The exclusions, each with its reason,
are in ``tests/coverage/exclusions.txt``: the assertion section at the end of each module
(``ifndef SYNTHESIS``) and the package's constant functions, which run only at elaboration.
Two kinds of code have no coverage point and are in neither figure: a generate branch that no
build elaborates (such as an elaboration-time parameter check, or a RAM mapping that no bench
builds), and a continuous assignment without ``?:``.

For the cover points above, each bench run writes its cocotb-coverage database;
``make coverage`` merges them all and fails on any bin not hit and on any item of the list
above that no bench defines (``tests/coverage/cover_points.txt`` maps each item to its cover
point and bins).

Mutants
-------

``make mutants`` checks that the benches catch faults. ``mutants/mutants.tsv`` holds 30
deliberate one-line faults (test bugs, never part of the design): for each, the RTL line, its
old and new text, whether it is control or data logic, and the one test that must catch it.
The lines were drawn once with ``shuf`` from the lines of the six units that hold an
assignment or a condition, five per unit and half of them in control logic; the table's header
gives the command and its seed. Each fault is applied to its own copy of the RTL, never
through a switch in the design, and that one test runs on the copy with the RTL's assertions
compiled out (``-DSYNTHESIS``), so that the bench, not the RTL's own assertion, must catch it.
Every named test first passes on the unchanged RTL built the same way. The target fails when
a fault listed as caught survives, on a build error, on a wall-clock time-out (a bench's
cycle watchdog failing the test is a catch), and on a row it cannot apply. A surviving fault
gets a new test, or an eqy proof that it is equivalent; at most two may be waived, each with
its reason in the table.
