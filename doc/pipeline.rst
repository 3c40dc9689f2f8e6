Pipeline and latencies
======================

Cycle N is the cycle in which an event is on the watched port's pins.

===== ========== ==========================================================================
stage cycle      work
===== ========== ==========================================================================
T     edge ↑ N   port signals and ``trig_i`` into the tap flops, no logic in front
E     N+1        from the tap flops, the unit state and the active configuration: window
                 hit, every checker's fault and state update, every comparator in
                 parallel, the sequencer's next state and fire, the trace record assembled
                 and captured into the RAM input flops, status updates
W     N+2        the record is written into the macro (clocked at the end of N+2);
                 ``trig_o``, ``fault_o`` and ``irq_o`` show cycle N's outcome
===== ========== ==========================================================================

Latency of every observable effect of an event in port cycle N:

=========================================== ===========================================
effect                                      cycle it is first visible
=========================================== ===========================================
fault bit in the fault vector (internal)    N+1 (E)
``trig_o`` pulse for a fire caused by N     N+2
``fault_o`` rises for a fault in N          N+2
``irq_o`` rises for a cause set by N        N+2
sticky bit, counter, first-fault record     registers read it from N+2 on
record of cycle N in the macro              written at the end of N+2
slave command (write accepted in R)         acts in R+1 (S1); takes effect at the end of R+1
slave read (accepted in R)                  response in R+4
commit landing at the end of cycle X        cycle X+1 is the first E cycle under the new
                                            configuration
=========================================== ===========================================

Rules for the E stage, the critical stage at 2000 ps:

* The order check's response side compares the tapped ``rdata`` with every outstanding
  expected word in parallel and selects the result with the one-hot id match: a comparison,
  then a select, never a mux and then a comparison.
* The write-history lookup is WR_TRACK parallel address compares and a newest-first priority
  select.
* Every stage comparator is evaluated in parallel; the current stage selects one match,
  one-hot.
* Counter terminal conditions (repeat reached, timeout expired) are flags computed one cycle
  early and kept in flops; the stage advance is a match ANDed with a flag. The idle state's
  leave flag (stage 0 with R = 1) is decoded from the active copy, so the first cycle after
  a commit uses only the new settings and no flag waits for the landing decision.
* The grant-latency count is incremented a cycle early; E compares that registered count
  with the active ``gnt_limit``: two flops into one equality, in parallel with the other
  checkers and never behind a match.
* No unit's logic reads ``cfg_next`` (the configuration of the next cycle); it feeds only
  assertions that check the landing rule.
* The RAM's inputs come from flops; its read data is used one cycle after the read.
