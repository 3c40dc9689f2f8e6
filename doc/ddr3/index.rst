DDR3 command-timing checker (``ddr3_timing_checker``)
=====================================================

A companion block of survey-probe, usable alone. It watches the command side of a DDR3
controller's DFI interface and checks every command against the timing and bank-state rules
of the DDR3 SDRAM standard (JEDEC DDR3 SDRAM Standard), per bank and per rank,
exact to the DRAM clock (nCK). The case it is built for: a precharge issued too soon after
the previous command to its bank. It shares with survey_probe only the common pieces
(:doc:`../common/index`).

.. toctree::
   :maxdepth: 2

   decode
   rules
   status
   registers
   verification

Block diagram
-------------

::

   dfi_slot_i[PHASES] ─┐
   dfi_reset_n_i ──────┼─► TAP ──► DECODE + MODE ──► RULES (per rank, per bank, ──► STATUS ──► trig_o
                       │   (T)     (D: command,       every slot in parallel,        sticky,    fault_o
   trig_i ─────────────┘           rank, bank,        elapsed-time state) (E)        counters,  irq_o
                                   MR0/1/2 tracking)          │                      first
                                                              │ decoded commands     violation (W)
                                                              ▼
                                                         HISTORY RING (W) ◄── freeze on violation or trig_i
   slv_req_i ─► SLAVE (common register front end) ◄──► CONFIG (staged + active, validated COMMIT)
   slv_gnt_o ◄─                                    ◄── status, history readout, time base

One clock, the DFI clock (``clk_i``), 500 MHz on ASAP7 at WC and BC. Active-low
asynchronous reset ``rst_ni``; the integrator deasserts it synchronously to ``clk_i`` and
holds it low across at least one rising edge of ``clk_i``. Every watched input lands in a
tap flop with no logic in front of it; every output leaves a flop; the block only observes
DFI.

Slot ``p`` of DFI cycle ``n`` is DRAM clock ``n * PHASES + p``: all times and distances
below are in nCK.

Top-level ports
---------------

================= ==== ======================= ==============================================
port              dir  type                    meaning
================= ==== ======================= ==============================================
``clk_i``         in   logic                   DFI clock
``rst_ni``        in   logic                   active-low asynchronous reset
``dfi_slot_i``    in   slot_t [PHASES-1:0]     command slots: ``cke``, ``cs_n`` per rank,
                                               ``ras_n``, ``cas_n``, ``we_n``, ``bank``,
                                               ``address`` (A10 auto-precharge / all banks,
                                               A12 burst chop)
``dfi_reset_n_i`` in   logic                   DRAM reset (low: every rank in reset)
``trig_i``        in   logic                   external trigger: freezes the history
``slv_req_i``     in   slv_req_t               register port request (common front end)
``slv_gnt_o``     out  logic                   register port grant
``slv_rsp_o``     out  slv_rsp_t               register port response
``trig_o``        out  logic                   one-cycle pulse at every enabled violation
                                               cycle and at a software trigger
``fault_o``       out  logic                   level: an enabled sticky bit is set
``irq_o``         out  logic                   level: an enabled interrupt cause is pending
================= ==== ======================= ==============================================

Parameters: ``PHASES`` (1, 2 or 4, default 2), ``RANKS`` (1 to 4, default 1), ``ROW_W``
(13 to 16, default 16), ``HIST_DEPTH`` (default 64), and the type parameters ``slot_t``
(default ``ddr3_pkg::ddr3_slot_t``, whose ``cke`` and ``cs_n`` must be ``RANKS`` bits and
``address`` ``ROW_W`` bits), ``slv_req_t`` and ``slv_rsp_t`` (the common register port
structs). Illegal combinations stop elaboration with a message.

The package ``ddr3_pkg`` holds the defaults, the slot struct, the decoded command
``ddr3_cmd_t``, the fault codes, the configuration struct ``ddr3_cfg_t`` with its reset
value, and the violation record ``ddr3_viol_t``.

Pipeline
--------

===== ======== ===================================================================
stage cycle    work
===== ======== ===================================================================
T     edge ↑ N every slot, ``dfi_reset_n`` and ``trig_i`` into the tap flops
D     N+1      decode of every slot (command, rank mask, bank, address, ap, bc4,
               CKE transitions against the previous slot), mode tracking (MR0, MR1,
               MR2 per rank), registered at the end of D
E     N+2      every rule of every slot in parallel against the elapsed-time state,
               bank and rank state update; the enabled fault vector and the first
               violation of the cycle
W     N+3      status flops (sticky, counters, first-violation record), history
               write, ``trig_o`` high in N+3: within 3 DFI cycles of the command's
===== ======== ===================================================================

Units
-----

=================== ============================================ ==============================
unit                files                                        does
=================== ============================================ ==============================
tap                 ``ddr3/rtl/ddr3_tap.sv``                     registers the DFI slots
decode              ``ddr3/rtl/ddr3_decode.sv``                  command decode per slot
mode tracking       ``ddr3/rtl/ddr3_mode.sv``                    CL, CWL, AL, BL/BC, nWR per
                                                                 rank from MRS, else config
rules               ``ddr3/rtl/ddr3_rules.sv`` and the modules   elapsed-time state, every check
                    it instantiates (``ddr3_bank_*``,            of :doc:`rules`, fault vector,
                    ``ddr3_rank_*``)                             first violation
status              ``ddr3/rtl/ddr3_status.sv``                  common status bank: sticky,
                                                                 counters, first-violation
                                                                 record with time, ``trig_o``
history             ``ddr3/rtl/ddr3_hist.sv``                    common history ring of
                                                                 command cycles
configuration       ``ddr3/rtl/ddr3_cfg.sv``                     common staged/active shadow,
                                                                 validation of limits
slave               ``ddr3/rtl/ddr3_slave.sv``                   register map on the common
                                                                 register front end, decode
                                                                 and time registers
top                 ``ddr3/rtl/ddr3_timing_checker.sv``          wiring, parameter checks
=================== ============================================ ==============================

Interface of the rules unit to status and history (E-stage outputs, registered by the
receiver):

================ ==== ============================== ========================================
port             dir  type                           meaning
================ ==== ============================== ========================================
``cmd_i``        in   ddr3_cmd_t [PHASES-1:0]        decoded slots (D flops)
``mode_i``       in   ddr3_mode_t                    tracked mode per rank, the limits and
                                                     enables of the cycle (D flops, from the
                                                     active configuration of the D cycle)
``fault_o``      out  logic [DT_NUM_FAULTS-1:0]      E enabled faults of this cycle (any slot,
                                                     any rank)
``viol_o``       out  ddr3_viol_t                    E first enabled violation of the cycle
                                                     (valid when ``fault_o`` is not zero)
================ ==== ============================== ========================================

The history takes ``cmd_i`` of the same E cycle (aligned with ``fault_o``); a cycle whose
slots are all NOP/DES with CKE unchanged writes no entry.

A COMMIT lands at once: the elapsed-time counters do not depend on the limits, so every
check of a cycle uses one set (the copy active in the D cycle of its commands, registered
with the limits), and the next cycle uses the new one.
