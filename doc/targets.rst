Targets
=======

The three targets of the requirements, and where each is measured. A figure quoted in the
README names the make target that measured it.

===================== ==================================================== ========================
target                figure                                               measured by
===================== ==================================================== ========================
capture               one record per clock with no loss, at 500 MHz on     ``make test`` (top
                      ASAP7, the clock shared with the watched port        bench: every cycle of
                                                                           long random traffic
                                                                           in mode 0 is in the
                                                                           ring, bit-exact against
                                                                           the model); ``make pnr``
                                                                           for the clock (routing
                                                                           and slack at WC and BC)
trigger latency       the trigger fires within 2 cycles of the offending   ``make test``, per fire,
                      event, and that event's cycle is in the buffer       from the event's port
                                                                           cycle to ``trig_o``
commit                a committed configuration applies within 1 cycle of  ``make test``, per
                      the sequencer's next stage-0 cycle                   commit
===================== ==================================================== ========================

By design (see :doc:`pipeline`) ``trig_o`` rises in cycle N+2 for an event in cycle N, and a
commit lands at the end of the cycle whose ``idle_next`` is high, so the first cycle under the
new configuration is the idle cycle itself.

"The sequencer's next stage-0 cycle" in the commit target means its next idle cycle: stage 0
with no partial repeat count and no running timeout (a stage-0 cycle with a partial count is
not one). A pending commit lands at the end of cycle X, the first cycle whose ``idle_next``
is high; cycle X+1 is that idle cycle and the first one evaluated under the new settings, so
the latency is 0 by design. The benches measure it on every commit and fail if the new
settings apply before that idle cycle or more than 1 cycle after it.
