Units
=====

Files in ``xtrig/rtl/`` (list ``xtrig_matrix.f``, which names the common files it uses).
Packages: ``xtrig_pkg`` (parameter defaults and ranges, the configuration struct
``xtrig_cfg_t``, fault codes, reason codes, entry layout constants) and ``xtrig_reg_pkg``
(offsets and fields of :doc:`registers`). Every unit has ``clk_i`` and ``rst_ni`` of the
matrix domain; a port-domain side names its clock and reset. "F" marks an output driven
straight by a flop, "C" a combinational output. Outputs are numbered o = j for port j and
o = 16 + e for external output e (``NUM_OUT`` = 20 slots; only existing ones are built).

Configuration struct ``xtrig_cfg_t`` (fixed size, for PORTS 16, EXT_IN 4, 20 outputs; entries
that do not exist are never written and keep their reset value): ``fault_en[3:0]``,
``gate[7:0]``, ``log_freeze[7:0]``, ``ext_filter[7:0]``, ``in_trig[16][7:0]``,
``in_fault[16][7:0]``, ``ext_map[4][7:0]``, ``ext_rise[4]``, ``ext_fall[4]``,
``out_delay[20][8:0]``, ``out_oneshot[20]``, ``out_map[20][7:0]``.

``xtrig_port_rst``: port reset bridge (one per async port)
----------------------------------------------------------

================= ==== ======= ===================================================================
port              dir  type    meaning
================= ==== ======= ===================================================================
``port_clk_i``    in   logic   port clock
``port_rst_ni``   in   logic   port reset
``prst_no``       out  logic   F port-domain reset (:doc:`crossing`, asserts with ``rst_ni`` or
                               ``port_rst_ni``, releases at the 2nd port edge)
``port_up_o``     out  logic   F ``clk_i``: port is out of reset (low 2 edges after
                               ``port_rst_ni`` falls, high 4 edges after it rises)
================= ==== ======= ===================================================================

``xtrig_evt_merge``: pending kinds and merged count (port domain)
-----------------------------------------------------------------

Parameters ``KINDS`` (2), ``COUNT_W`` (8). Implements the merge of :doc:`crossing` for one
port: clock ``clk_i`` and reset ``rst_ni`` of the domain it is placed in.

================= ==== =============== ==========================================================
port              dir  type            meaning
================= ==== =============== ==========================================================
``evt_i``         in   [KINDS-1:0]     events of this cycle
``ready_i``       in   logic           the crossing can launch this cycle
``launch_o``      out  logic           C launch this cycle (``ready_i`` and kinds nonzero)
``kinds_o``       out  [KINDS-1:0]     C payload kinds (``pend | evt``)
``count_o``       out  [COUNT_W-1:0]   C payload merged count (saturating)
``pend_o``        out  [KINDS-1:0]     F pending kinds
================= ==== =============== ==========================================================

``xtrig_port_in``: port front end (one per port)
------------------------------------------------

Parameter ``ASYNC`` (bit). Same-clock: in flops and edge detect on ``clk_i``; ``merged_o``
is 0 and the port-domain inputs are unused. Async: in flops, edge detect and merge on
``port_clk_i`` with ``prst_ni``, then ``cmn_hs_cross`` (DATA_W 10: kinds, count) into
``clk_i`` with ``dst_clr`` = ``port_clr_i``.

================= ==== ======= ===================================================================
port              dir  type    meaning
================= ==== ======= ===================================================================
``port_clk_i``    in   logic   port clock
``prst_ni``       in   logic   port-domain reset
``port_clr_i``    in   logic   ``clk_i``: not ``port_up`` (clears the crossing's matrix end)
``trig_i``        in   logic   pin ``port_trig_i[k]`` (into a flop)
``fault_i``       in   logic   pin ``port_fault_i[k]`` (into a flop)
``evt_o``         out  [1:0]   C ``clk_i`` map stage: bit 0 TRIG, bit 1 FAULT delivered this cycle
``merged_o``      out  [7:0]   C ``clk_i``: merged count of this cycle's transfer (0 without one)
================= ==== ======= ===================================================================

``xtrig_ext_in``: external input (one per input)
------------------------------------------------

================= ==== ======= ===================================================================
port              dir  type    meaning
================= ==== ======= ===================================================================
``ext_i``         in   logic   pin, asynchronous (into ``cmn_sync``)
``filter_i``      in   [7:0]   EXT_FILTER (active)
``rise_en_i``     in   logic   EXT_RISE[e]
``fall_en_i``     in   logic   EXT_FALL[e]
``evt_o``         out  logic   F event, map stage of this cycle
================= ==== ======= ===================================================================

``xtrig_core``: map stage (combinational)
-----------------------------------------

Parameters PORTS, CHANNELS, EXT_IN, EXT_OUT.

================= ==== ====================== ==================================================
port              dir  type                   meaning
================= ==== ====================== ==================================================
``trig_ev_i``     in   [PORTS-1:0]            kind TRIG delivered per port
``fault_ev_i``    in   [PORTS-1:0]            kind FAULT delivered per port
``ext_ev_i``      in   [EXT_IN_W-1:0]         external input events (ignored at EXT_IN 0)
``sw_i``          in   [CHANNELS-1:0]         software pulses
``cfg_i``         in   xtrig_cfg_t            active configuration
``chan_o``        out  [CHANNELS-1:0]         C channels after the gate
``req_o``         out  [PORTS+EXT_OUT_W-1:0]  C output requests: ports 0..PORTS-1, then
                                              external outputs (the top bit unused at EXT_OUT 0)
``any_o``         out  logic                  C an event in this cycle (a log entry)
================= ==== ====================== ==================================================

``xtrig_out``: one-shot, delay and output stage (one per output)
----------------------------------------------------------------

Parameter ``ASYNC`` (bit; 0 for external outputs). Async: ``cmn_hs_cross`` (DATA_W 1) with
``src_clr`` = not ``port_up_i``; the pulse flop on ``port_clk_i`` / ``prst_ni``.

================= ==== ======= ===================================================================
port              dir  type    meaning
================= ==== ======= ===================================================================
``port_clk_i``    in   logic   port clock (async)
``prst_ni``       in   logic   port-domain reset (async)
``port_up_i``     in   logic   ``clk_i``: port is up (tie 1 when same-clock)
``req_i``         in   logic   request of this cycle (map stage)
``delay_i``       in   [8:0]   DELAY (active; bit 8 never set in the active copy)
``oneshot_i``     in   logic   ONESHOT (active)
``rearm_i``       in   logic   REARM command (S1 cycle)
``trig_o``        out  logic   F the output pin (port domain when async, else ``clk_i``)
``spent_o``       out  logic   F one-shot used
``fired_o``       out  logic   C ``clk_i``: fired (same-clock) or launched (async) this cycle
``merged_o``      out  [1:0]   C ``clk_i``: merges of this cycle (0 to 2)
================= ==== ======= ===================================================================

``xtrig_log``: event log
------------------------

Parameter LOG_DEPTH; an entry is ``XT_ENTRY_W`` = 256 bits, the eight words of
:doc:`log` (bits that are always 0 are constant flops that synthesis removes). The read
follows the common front end's RAM
path: index registered at the end of S1, entry line registered at the end of S2, ``rd_data_o``
valid in S3 and held until the next read.

================= ==== ==================== ====================================================
port              dir  type                 meaning
================= ==== ==================== ====================================================
``wr_i``          in   logic                event cycle (map stage)
``entry_i``       in   [255:0]              the cycle's entry (word w at bits 32w up)
``freeze_i``      in   [7:0]                LOG_FREEZE (active)
``rearm_i``       in   logic                REARM (S1 cycle)
``rd_req_i``      in   logic                S1 read of an entry (only while FROZEN, in range)
``rd_index_i``    in   [POS_W-1:0]          S1 entry index
``rd_data_o``     out  [8*32-1:0]           F S3 the entry as 8 words (:doc:`log` layout)
``state_o``       out  cmn_hist_e           F RECORDING, POST, FROZEN
``valid_o``       out  [POS_W:0]            F entries held
``lost_o``        out  logic                F STATUS LOG_LOST
``full_o``        out  logic                C fault LOG_FULL this cycle
``frozen_o``      out  logic                C the log becomes FROZEN this cycle
``first_o``       out  logic                C entry 0 is written this cycle
================= ==== ==================== ====================================================

``xtrig_status``: status bank, counters, first-event times
----------------------------------------------------------

Wraps ``cmn_status_bank`` (NUM_CODES 4, record = the fault vector) and holds the counters and
first-event times of :doc:`log`. Inputs: ``clear_i``, ``sticky_clr_i[3:0]``,
``fault_en_i[3:0]``, ``fault_i[3:0]`` (map stage), ``time_i[63:0]``, ``trig_ev_i``,
``fault_ev_i`` ``[PORTS-1:0]``, ``merged_i[PORTS-1:0][7:0]``, ``fired_i[NUM_OUT-1:0]``,
``out_merged_i[NUM_OUT-1:0][1:0]``. Outputs (F): ``sticky_o``, ``fault_count_o[4][16]``,
``fv_valid_o``, ``fv_rec_o[3:0]``, ``fv_time_o[63:0]``, ``fault_pin_o``, ``any_o`` (C),
``in_trig_o``, ``in_fault_o``, ``in_merged_o`` ``[PORTS][16]``, ``out_fired_o``,
``out_merged_o`` ``[NUM_OUT][16]``, ``first_valid_o[PORTS-1:0]``,
``first_time_o[PORTS][64]``.

``xtrig_cfg``: configuration
----------------------------

Wraps ``cmn_cfg_shadow`` (``land_en_i`` tied high, REASON_W 4) with the validation of
:doc:`registers` on the staged copy: ``stg_we_i``, ``stg_cfg_i``, ``commit_i``,
``cancel_i``, ``clear_i``; outputs ``staged_o``, ``active_o``, ``state_o``, ``reason_o``,
``reject_err_o``, ``pending_o``, ``land_count_o``, ``landed_o``, ``rejected_o`` as the shadow's.

``xtrig_slave``: register map
-----------------------------

``cmn_reg_front`` (RAM_WORDS 8, NUM_IRQ 6), ``cmn_reg_decode`` (HIST_DEPTH LOG_DEPTH,
ENTRY_WORDS 8, HIST_BASE 0x1000), ``cmn_time_regs`` (FV_TIME_OFF 0x2C) and the fixed-page
and configuration-region decode of :doc:`registers`. Its outputs to the block are S1 events:
``cmd_commit_o``, ``cmd_cancel_o``, ``cmd_clear_o``, ``cmd_rearm_o``, ``sw_pulse_o[CHANNELS-1:0]``
(nonzero for the cycle after a SW_PULSE write or SW_TRIGGER command: a flop), ``stg_we_o``,
``stg_cfg_o``, ``sticky_clr_o``, ``time_load_o``, ``time_load_value_o``, ``log_rd_req_o``,
``log_rd_index_o``.

Assertions
----------

Each unit ends with its assertions (simulation only), held off until its domain's first
reset. Among them: the handshake's payload is stable while ``req`` is up, one valid per
request, no launch without ``ready``; a merged and a delivered decision never for one event;
the active copy changes only at a landing; a log write never while FROZEN; a log read only
while FROZEN and in range; the active copy never holds a DELAY above 255 or a channel bit at
or above CHANNELS.
