Unit interfaces
===============

Every unit takes ``clk_i`` and ``rst_ni`` (omitted below, except for the combinational
``sp_trig_cmp``) and the types of ``survey_probe_pkg``. Port structs are type parameters
with the package's structs as defaults. "E" marks a combinational output valid in the E
cycle; "F" marks an output driven by a flop.

``sp_tap``
----------

================ ==== ================ ==================================================
port             dir  type             meaning
================ ==== ================ ==================================================
``mon_req_i``    in   mon_req_t        watched request (top-level pins)
``mon_gnt_i``    in   logic            watched grant
``mon_rsp_i``    in   mon_rsp_t        watched response
``trig_i``       in   logic            external trigger
``cfg_i``        in   cfg_t            active configuration (window)
``tap_o``        out  tap_t            F port fields; E window bits
================ ==== ================ ==================================================

``sp_checker_bank``
-------------------

Parameters ``OUTSTANDING``, ``WR_TRACK``, ``MAX_GNT_LAT``.

================ ==== ==================== ============================================
port             dir  type                 meaning
================ ==== ==================== ============================================
``tap_i``        in   tap_t                tap record
``cfg_i``        in   cfg_t                active configuration
``ts_i``         in   logic [63:0]         time of this E cycle
``clear_i``      in   logic                CLEAR command
``sticky_clr_i`` in   logic [5:0]          W1C of ``REG_FAULT_STICKY``
``fault_o``      out  logic [5:0]          E enabled fault vector of this cycle
``status_o``     out  bank_status_t        F sticky bits, counters, first-fault record
                                           (fields in :doc:`checkers`)
``fault_pin_o``  out  logic                F ``fault_o`` of the top level
================ ==== ==================== ============================================

``sp_trig_cmp`` (combinational)
-------------------------------

================ ==== ============ ==========================
``stage_cfg_i``  in   stage_cfg_t  the stage's comparator fields
``tap_i``        in   tap_t        tap record
``fault_i``      in   logic [5:0]  fault vector
``match_o``      out  logic        the stage matches
================ ==== ============ ==========================

``sp_trig_seq``
---------------

Parameters ``TRIG_STAGES``, ``CNT_W``.

================ ==== ==================== ============================================
``cfg_i``        in   cfg_t                active configuration
``tap_i``        in   tap_t                tap record
``fault_i``      in   logic [5:0]          fault vector
``eval_i``       in   logic                armed and no ARM/DISARM this cycle
``sw_trig_i``    in   logic                SW_TRIGGER command
``arm_i``        in   logic                ARM command (clears the trigger counter)
``clear_i``      in   logic                CLEAR command (clears the trigger counter)
``ts_i``         in   logic [63:0]         time of this E cycle
``fire_o``       out  logic                E this cycle fires
``trig_o``       out  logic                F ``trig_o`` of the top level
``idle_next_o``  out  logic                E next state is idle
``status_o``     out  seq_status_t         F stage, trigger count, trigger time (64 bits)
================ ==== ==================== ============================================

``sp_cfg_shadow``
-----------------

Parameters ``TRACE_DEPTH``, ``TRIG_STAGES``, ``MAX_GNT_LAT``.

================ ==== ================ ==================================================
``stg_we_i``     in   logic            staged write (from the slave)
``stg_cfg_i``    in   cfg_t            the whole new staged copy (the slave merges the field)
``commit_i``     in   logic            COMMIT command
``cancel_i``     in   logic            CANCEL command
``clear_i``      in   logic            CLEAR command
``idle_next_i``  in   logic            the sequencer's ``idle_next``
``staged_o``     out  cfg_t            F staged copy
``active_o``     out  cfg_t            F active copy
``next_o``       out  cfg_t            E active copy of the next cycle
``status_o``     out  commit_status_t  F commit state, reason, reject error, pending, count
``landed_o``     out  logic            E a commit lands at the end of this cycle
``rejected_o``   out  logic            E a commit is rejected in this cycle
================ ==== ================ ==================================================

The shadow enforces the lock itself (a staged write while pending is ignored); the slave
logs it.

``sp_trace_buf``
----------------

Parameters ``TRACE_DEPTH``, ``AUTO_ARM``.

================ ==== ====================== ============================================
``tap_i``        in   tap_t                  tap record
``fault_i``      in   logic [5:0]            fault vector
``fire_i``       in   logic                  the sequencer fires
``stage_i``      in   logic [SP_STAGE_W-1:0] current sequencer stage
``ts_i``         in   logic [63:0]           time of this E cycle; a record keeps its low
                                             ``SP_TS_W`` bits
``cfg_i``        in   cfg_t                  active configuration
``arm_i``        in   logic                  ARM command (wins over a DISARM)
``disarm_i``     in   logic                  DISARM command
``eval_o``       out  logic                  E PRE or POST and no ARM/DISARM
``status_o``     out  buf_status_t           F state, counts, positions
``done_o``       out  logic                  E DONE is entered at the end of this cycle
``rd_req_i``     in   logic                  trace read (slave S1); IDLE or DONE only
``rd_index_i``   in   logic [SP_POS_W-1:0]   record index r (0 = oldest)
``rd_data_o``    out  rec_t                  record, two cycles after ``rd_req_i``; holds
                                             until the next read
================ ==== ====================== ============================================

The buffer reads ``pre_count`` (at a first fire) and ``capture_mode`` (every E cycle) of
``cfg_i``. A read request in PRE or POST is dropped, and an assertion reports it: the slave
never sends one. A read at an index beyond the valid count returns whatever the ring holds
there (the slave never sends one either).

``sp_trace_ram``
----------------

Parameters ``WIDTH``, ``DEPTH``.

================ ==== ==================== ============================================
``en_i``         in   logic                access this cycle
``we_i``         in   logic                the access is a write
``addr_i``       in   logic [clog2(DEPTH)] word address
``wdata_i``      in   logic [WIDTH]        write data
``rdata_o``      out  logic [WIDTH]        read data, in the cycle after a read is
                                           presented; holds until the next read
================ ==== ==================== ============================================

The caller drives the port from flops (the trace buffer's RAM input flops), so the macro's
address, data and write-enable pins are flops and its chip enables are a two-level decode of
them. See :doc:`trace`.

``sp_slave``
------------

Parameters ``slv_req_t``, ``slv_rsp_t``, and all size parameters (for the parameter
registers and the trace window).

================== ==== ================ ==================================================
``slv_req_i``      in   slv_req_t        slave request pins
``slv_gnt_o``      out  logic            F grant
``slv_rsp_o``      out  slv_rsp_t        F response
``cmd_arm_o``      out  logic            S1 commands, one-cycle pulses
``cmd_disarm_o``   out  logic
``cmd_commit_o``   out  logic
``cmd_cancel_o``   out  logic
``cmd_sw_trig_o``  out  logic
``cmd_clear_o``    out  logic
``sticky_clr_o``   out  logic [5:0]      S1 W1C of the fault sticky bits
``stg_we_o``       out  logic            S1 staged write, not while pending
``stg_cfg_o``      out  cfg_t            S1 staged copy with the written field merged
``staged_i``       in   cfg_t            staged copy (readback, merge base)
``active_i``       in   cfg_t            active copy (readback)
``commit_i``       in   commit_status_t  commit status
``bank_i``         in   bank_status_t    fault status
``seq_i``          in   seq_status_t     sequencer status
``buf_i``          in   buf_status_t     capture status
``rd_req_o``       out  logic            S1 trace read
``rd_index_o``     out  logic [15:0]     record index
``rd_data_i``      in   rec_t            record read
``evt_fault_i``    in   logic            E any enabled fault this cycle (OR of the vector)
``evt_fire_i``     in   logic            E fire
``evt_done_i``     in   logic            E DONE entered
``evt_landed_i``   in   logic            E commit landed
``evt_rejected_i`` in   logic            E commit rejected
``time_i``         in   logic [63:0]     the time base (REG_TIMESTAMP, error log time)
``time_load_o``    out  logic            S1 load the time base (REG_TIME_LOAD_HI write)
``time_value_o``   out  logic [63:0]     S1 the value to load
``irq_o``          out  logic            F ``irq_o`` of the top level
================== ==== ================ ==================================================

``cmn_timebase`` (common folder) is described in :doc:`timebase`.

Status bundles
--------------

The packed structs between the units, fields most significant first (``survey_probe_pkg``):

=================== ======================================================================
struct              fields
=================== ======================================================================
``first_fault_t``   ``valid``, ``fault[5:0]``, ``ts[63:0]``, ``req_id[ID_W]``,
                    ``rsp_id[ID_W]``, ``addr[ADDR_W]``, ``rsp_valid``, ``rsp_hit``,
                    ``rsp_exp``, ``rd_addr[ADDR_W]``, ``rdata[DATA_W]``,
                    ``exp_data[DATA_W]``, ``age[7:0]`` (the record of :doc:`checkers`)
``bank_status_t``   ``sticky[5:0]``, ``count[5:0][15:0]`` (code 5 first), ``first``
``seq_status_t``    ``stage[SP_STAGE_W]``, ``trig_count[15:0]``, ``trig_ts[63:0]``
``buf_status_t``    ``state[1:0]``, ``valid_count[15:0]``, ``oldest[15:0]``, ``wptr[15:0]``,
                    ``trig_index[15:0]``, ``triggered``
``commit_status_t`` ``state[2:0]``, ``reason[3:0]``, ``reject_err``, ``pending``,
                    ``land_count[15:0]``
=================== ======================================================================

``survey_probe`` wires the units and the time base and owns no logic beyond them, except the
OR of the fault vector that forms ``evt_fault_i``; it checks the parameter set at elaboration (see
:doc:`overview`) and carries the cross-unit assertions.
