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
                   compared with the model every cycle; reset in operation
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
                   model, commit latency measured on every commit
trace buffer       P = 0, 1, TRACE_DEPTH/2, TRACE_DEPTH; early triggers; wrap; a trigger
                   into a full ring at depth 1024 on the four macro banks; the automatic
                   stop; the three capture modes; DISARM in PRE and POST; ARM with reads
                   in flight (the bank pins watched every cycle); fires in POST; the
                   timestamp; read data held until the next read, through capture
                   writes, ARM and DISARM; readout of every record against the model;
                   reset in operation; random initial state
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
                   fault cycles outside the window; REQ_UNSTABLE raising the FAULT cause
================== ====================================================================

Cover points
------------

* every fault kind raised, alone and with another in the same cycle (OUTSTANDING_OVF alone
  needs OUTSTANDING < 2**ID_W, ID_REUSE alone needs OUTSTANDING >= 2: builds without them
  exclude those bins);
* a write-history hit at every age 0 .. WR_TRACK-1, and a miss;
* an id reused in the response's cycle and in the cycle after;
* every sequencer stage reached; fire by the last stage, by software, on the first armed
  cycle; timeout in every stage; consecutive restart;
* every rejection reason; commit while stage k for every k; commit while disarmed; cancel;
  staged write while pending; staged write in a rejected COMMIT cycle;
* every capture state; each capture mode; P = 0, 1, TRACE_DEPTH; early trigger; wrap;
* every slave error cause.
