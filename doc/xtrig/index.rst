Cross-trigger matrix (``xtrig_matrix``)
=======================================

A companion block of survey-probe, usable alone. It links several instruments so that one
instrument's violation freezes the others' histories at the same moment, and it records which
instrument fired first and when. The instruments it links may run on different clocks; this
block is the project's first with more than one clock, and its clock-domain crossings are the
part it must get right. It shares with the other blocks only the common pieces
(:doc:`../common/index`), among them the two-flop synchronizer and the handshake crossing.

.. toctree::
   :maxdepth: 2

   crossing
   matrix
   log
   registers
   units
   verification

Block diagram
-------------

::

  port k domain (port_clk_i[k])        matrix domain (clk_i)                          port j domain
  ───────────────────────────────      ──────────────────────────────────────────     ─────────────────
  port_trig_i[k] ─► in flops ─► edge ─► merge ═══► cmn_hs_cross ═══►┐
  port_fault_i[k]─►            detect   (pending    (req/ack, data   │   MAP STAGE (one cycle)
                                         kinds,      held while req)  ├─► in map ─► gate ─► channels ─┐
  same-clock port: in flops ─► edge detect (clk_i) ──────────────────┤   (port x kind,   (CHANNELS)   │
  ext_i[e] ─► cmn_sync ─► filter ─► edge ───────────────────────────┤    ext -> chans)               │
  SW_PULSE / SW_TRIGGER ─► sw flops ────────────────────────────────┘                               │
                                                                                                     ▼
                         EVENT LOG (LOG_DEPTH entries, flops) ◄── entry ◄──────────────── out map (channels -> outputs)
                         first-event times, counters, status                                       │
                                                                           per output: one-shot ─► delay (0..255)
                                                                                                     │
                      ext_o[e] ◄── flop ◄───────────────── same-clock output ◄───────────────────────┤
                      port_trig_o[j] (same-clock port) ◄── flop ◄─────────────────────────────────────┤
                                                                      async port: merge ═══► cmn_hs_cross ═══► flop ─► port_trig_o[j]
  slv_req_i ─► SLAVE (common register front end) ◄──► CONFIG (staged + active, validated COMMIT)
  slv_gnt_o, slv_rsp_o ◄─                      ◄── status bank, counters, log readout, time base ──► fault_o, irq_o

The register slave, the configuration, the map stage, the event log, the external inputs and
outputs and the 64-bit time base run on the matrix clock ``clk_i``. A port whose bit of
``PORT_ASYNC`` is set has its own clock ``port_clk_i[k]`` and reset ``port_rst_ni[k]``; its
input edge detection and the port end of its two crossings run on that clock. A port whose
bit is clear runs on ``clk_i``: its pins are registered once by ``clk_i`` with no
synchronizer, and its ``port_clk_i[k]`` and ``port_rst_ni[k]`` are not used.

Every input lands in a flop with no logic in front of it (a synchronizer's first flop for
``ext_i``); every output leaves a flop. 500 MHz (2000 ps) on ASAP7 on ``clk_i`` and on every
port clock, at WC and BC.

Events and outputs
------------------

An *event* is one of:

* a rising edge of ``port_trig_i[k]`` (kind TRIG of port k) or of ``port_fault_i[k]``
  (kind FAULT of port k), detected in the port's domain;
* an edge of an external input ``ext_i[e]`` after its filter (:doc:`matrix`);
* a software channel pulse (a write of SW_PULSE, or the SW_TRIGGER command).

An *output* is one of the PORTS port outputs ``port_trig_o[j]`` and the EXT_OUT external
outputs ``ext_o[e]``. The map stage turns the events delivered in one ``clk_i`` cycle into
channel pulses and output requests, in that one cycle, under one configuration.

Top-level ports
---------------

====================== ==== ====================== ==============================================
port                   dir  type                   meaning
====================== ==== ====================== ==============================================
``clk_i``              in   logic                  matrix clock
``rst_ni``             in   logic                  matrix reset, active low, asynchronous assert;
                                                   the integrator deasserts it synchronously to
                                                   ``clk_i``. Also resets every port domain
``port_clk_i``         in   [PORTS-1:0]            port clocks (bit k used where PORT_ASYNC[k])
``port_rst_ni``        in   [PORTS-1:0]            port resets, active low, asynchronous assert,
                                                   deasserted synchronously to ``port_clk_i[k]``
                                                   (bit k used where PORT_ASYNC[k])
``port_trig_i``        in   [PORTS-1:0]            instrument k's ``trig_o`` (pulse), in port k's
                                                   domain
``port_fault_i``       in   [PORTS-1:0]            instrument k's ``fault_o`` (level), in port
                                                   k's domain
``port_trig_o``        out  [PORTS-1:0]            F to instrument k's ``trig_i``: high one cycle
                                                   of port k's clock per delivered output
``ext_i``              in   [EXT_IN_W-1:0]         external trigger inputs, asynchronous
``ext_o``              out  [EXT_OUT_W-1:0]        F external trigger outputs, ``clk_i``, one
                                                   cycle per delivered output
``slv_req_i``          in   slv_req_t              register port request (common front end)
``slv_gnt_o``          out  logic                  F register port grant
``slv_rsp_o``          out  slv_rsp_t              F register port response
``fault_o``            out  logic                  F an enabled sticky status bit is set
``irq_o``              out  logic                  F an enabled interrupt cause is pending
====================== ==== ====================== ==============================================

F: driven straight by a flop. ``EXT_IN_W`` is ``EXT_IN`` when it is at least 1, else 1;
likewise ``EXT_OUT_W``. With ``EXT_IN = 0`` the one bit of ``ext_i`` exists and is ignored
(tie it low); with ``EXT_OUT = 0`` the one bit of ``ext_o`` is driven 0. No port is ever of
zero width. Unused port clock and reset bits (same-clock ports) should be tied low.

Parameters
----------

=============== =============== ============== ==============================================
parameter       default         legal          meaning
=============== =============== ============== ==============================================
``PORTS``       4               2 to 16        instrument ports
``CHANNELS``    4               1 to 8         broadcast channels
``EXT_IN``      1               0 to 4         external trigger inputs
``EXT_OUT``     1               0 to 4         external trigger outputs
``PORT_ASYNC``  ``16'h000C``    bits below     bit k set: port k has its own clock and
                                PORTS only     reset (ports 2 and 3 at the defaults)
``LOG_DEPTH``   32              2 to 64, a     event log entries
                                power of two
``slv_req_t``   cmn_slv_req_t                  register port request struct
``slv_rsp_t``   cmn_slv_rsp_t                  register port response struct
=============== =============== ============== ==============================================

``PORT_ASYNC`` is ``logic [15:0]`` whatever PORTS is. Elaboration stops with a message for a
value outside the legal column, for a ``PORT_ASYNC`` bit set at or above PORTS, and (in the
common front end) for slave structs whose field widths are not the register port's.

Pipeline and latency
--------------------

Port cycle N is the cycle of port k's clock at whose ending edge the pin is first sampled
high. Ts, Tc, Td are the periods of the source port's clock, ``clk_i`` and the destination
port's clock. "Launch edge" is the edge at which a crossing's request flop rises.

=================================== =========================================================
path                                timing
=================================== =========================================================
same-clock port pin to map stage    the map stage is cycle N+1 (edge detect from the in flops)
async port pin to launch            launched at the edge ending N+1 if the crossing is ready
                                    (else later, :doc:`crossing`)
launch to map stage (async in)      the map stage is the ``clk_i`` cycle that begins at the
                                    second ``clk_i`` edge after the launch edge
ext_i pin to map stage              sampled at edge E; synchronizer 2 edges; with filter F the
                                    new level must be seen F+1 cycles; the map stage is the
                                    cycle after the filter flips: cycle E+F+3 counted from
                                    the cycle ending at E
SW_PULSE / SW_TRIGGER               S1 cycle t of the write; the map stage is t+1
map stage n to output stage         cycle n + DELAY of the output (DELAY 0: n itself)
output stage m, same-clock port     ``port_trig_o`` / ``ext_o`` high in cycle m+1
or external output
output stage m, async port          launched at the edge ending m if the crossing is ready;
                                    ``port_trig_o`` high in the port cycle that begins at the
                                    third port edge after the launch edge
map stage n to log, counters,       written at the edge ending n; readable by an S1 in n+1
first-event times, status
=================================== =========================================================

Targets (delay 0, crossings idle):

* same-clock port to same-clock port: pin first sampled high at the end of cycle N,
  ``port_trig_o`` high in cycle N+2 (target: within 3 ``clk_i`` cycles);
* async to async: from the start of cycle N to the start of the first ``port_trig_o`` cycle
  at most 2 Ts + 3 Tc + 3 Td (target: 3 Ts + 3 Tc + 3 Td);
* same-clock to async: 2 Tc + 3 Td after the start of cycle N at most; async to same-clock:
  2 Ts + 3 Tc at most.

The payload of an incoming transfer is read by the map stage in the cycle of the synchronized
request, through an AND with that request (:doc:`crossing`): no extra capture stage, so the
``clk_i`` share of the latency is the synchronizer's two edges and the map stage.

Errors
------

====================================================== =========================================
case                                                   response
====================================================== =========================================
event while its port's crossing is busy                held pending or counted as merged
                                                       (:doc:`crossing`); never dropped silently
output request while its delay runs or its crossing    counted as merged (:doc:`matrix`)
already holds a pending output
event cycle while the log is FROZEN                    not logged; fault LOG_FULL (sticky,
                                                       counter), STATUS ``LOG_LOST``
merged count of a transfer saturated (255)             fault MERGE_SAT: accounting of that port
                                                       no longer exact
COMMIT with a delay above 255, a channel bit at or     rejected with its reason code, active
above CHANNELS, or LOG_FREEZE at or above LOG_DEPTH    copy unchanged (:doc:`registers`)
read of an unmapped register                           ``err``, zero data, logged (RD_UNMAPPED)
read of the log window while the log is not FROZEN     ``err`` (RD_HIST_RUNNING)
read of a log entry at or above the valid count        ``err`` (RD_HIST_RANGE)
write to an unmapped or read-only register             dropped, logged
reset of one port's domain while the others run        :doc:`crossing`, "Reset"
====================================================== =========================================
