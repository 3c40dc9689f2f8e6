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

Layout sign-off
---------------

``make pnr`` (about an hour, outside the per-landing checks) signs off a release. It runs, in
order, and fails if any step fails; each step still runs after a failed one, so one run shows
every result:

=================== ==================================================================
step                checks
=================== ==================================================================
layout flow         the stock OpenROAD flow on ASAP7 with ``flow/config.mk`` and
                    ``flow/constraint.sdc`` (one 2000 ps clock, 40 % of the period as
                    maximum delay on every port; minimum delay 0 on the inputs and
                    -50 ps on the outputs, a receiver's hold, so that hold repair
                    covers the port paths; corners WC and BC); the flow itself stops
                    on an unrouted net
port timing         ``flow/port_timing.tcl`` on the routed design with its extracted
                    parasitics: the worst setup and hold slack of the paths from the
                    inputs and of the paths to the outputs, at each corner
report reader       ``flow/pnr_report.py``: no router DRC violation; worst and total
                    negative setup and hold slack not below 0. The flow's metrics give
                    each slack as the worst over WC and BC (no per-corner figures), so
                    the reader also checks that the finish report names both corners
                    and shows at which corner the worst setup and the worst hold path
                    lie; the port timing report's eight slacks not below 0. A missing
                    file, section or metric, an unparsable value or a metric given
                    twice fails
netlist top test    the synthesized netlist (``1_2_yosys.v`` of the flow's results),
                    with the ASAP7 standard cells' Verilog models and the macro's
                    simulation model, through the top bench's capture case
                    ``target_capture_no_loss`` (cocotb on Verilator, random initial
                    state, expected values from the model). The netlist's ports are the
                    packed structs as flat vectors of the same widths, which the bench
                    already drives as whole words
netlist reset check ``tests/netlist/tb_reset_x.sv`` in Icarus: every flop and the ring
                    start at X, reset is applied with the ports idle, and ``slv_gnt_o``,
                    ``slv_rsp_o``'s ``rvalid`` and ``err``, ``trig_o``, ``fault_o`` and
                    ``irq_o`` must be known (neither X nor Z) in reset and in each of the
                    200 cycles after it. A compile or simulator error fails
=================== ==================================================================

Both netlist runs are zero-delay functional simulations (the cell models' timing checks are
off); timing is the report reader's. ``make netlist-survey_probe SP_PNR_WORK=<flow work
folder>`` reruns the two netlist steps alone on an existing flow work folder (default
``build/pnr``); compiling the gate-level model takes about half an hour, the runs a minute.
