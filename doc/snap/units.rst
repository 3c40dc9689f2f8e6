Controller units
================

The units inside ``snap_ctrl`` (:doc:`ctrl`), each its own file in ``snap/rtl/``, with
``clk_i`` and ``rst_ni``. "F" marks an output driven straight by a flop; "C" an output of
this cycle's logic (an event or a decode); the others are flops. Times are those of
:doc:`chain` and :doc:`ctrl`.

Sequencer (``snap_seq``)
------------------------

Parameters ``SEGMENTS``, ``CHAIN_W``.

======================= ==== ================== ===================================================
port                    dir  type               meaning
======================= ==== ================== ===================================================
``trig_i``              in   logic              the pin (into its flop here)
``sw_trig_i``           in   logic              S1 SW_TRIGGER
``test_cmd_i``          in   logic              S1 write of REG_CHAIN_TEST
``rearm_cmd_i``         in   logic              S1 REARM
``landed_i``            in   logic              the configuration lands in this cycle
``staged_i``            in   snap_cfg_t         the copy that lands (its mask and period)
``active_i``            in   snap_cfg_t         the active copy (enables, mask, period)
``geom_i``              in   snap_geom_t        beats and lanes of the active selection
``mem_full_i``          in   logic              stop mode and memory full
``sel_done_i``          in   logic              the last readback beat is in the tail flop
``test_done_i``         in   logic              a test's end cycle
``payload_done_i``      in   logic              the last dump beat is in the tail flop (``E``)
``snap_done_i``         in   logic              the snapshot's done cycle
``chain_ctl_o``         out  snap_ctl_t         F token to the first segment
``chain_head_o``        out  [CHAIN_W-1:0]      F head beat, one cycle behind its token
``land_en_o``           out  logic              C idle: a commit may land
``accept_o``            out  logic              C a trigger is accepted (cycle ``A``)
``source_o``            out  [1:0]              C its source (TRIG_IN, SOFTWARE, PERIODIC)
``cap_cycle_o``         out  logic              C the capture cycle ``A + SEGMENTS``
``missed_o``            out  logic              C a trigger is missed
``refused_o``           out  logic              C a trigger is refused (full)
``sources_o``           out  [2:0]              C the trigger sources of the cycle
``select_start_o``      out  logic              C a landing with a new mask (select pass next)
``rearm_apply_o``       out  logic              C a REARM applies: the memory empties
``test_start_o``        out  logic              C a chain-length test starts (cycle ``Y``)
``dump_start_o``        out  logic              C the capture cycle: the deserializer arms
``abandon_o``           out  logic              C the dump watchdog expires
``select_timeout_o``    out  logic              C the select-pass watchdog expires
``running_o``           out  logic              C capture or dump (from the state flop)
``selecting_o``         out  logic              C select pass
``testing_o``           out  logic              C chain-length test
``rearm_pend_o``        out  logic              F REARM queued
``test_pend_o``         out  logic              F chain-length test queued
``dump_cycles_o``       out  [15:0]             F cycles of the last dump, first token to ``E``
======================= ==== ================== ===================================================

Deserializer (``snap_deser``)
-----------------------------

Parameters ``SEGMENTS``, ``CHAIN_W``, ``SEG_W_TAB``, ``SEG_ID_TAB`` (the expected chain).

======================= ==== ================== ===================================================
port                    dir  type               meaning
======================= ==== ================== ===================================================
``chain_ctl_i``         in   snap_ctl_t         token back from the last segment (into a flop)
``chain_tail_i``        in   [CHAIN_W-1:0]      beat from the last segment (into a flop)
``geom_i``              in   snap_geom_t        payload words and lanes
``mask_i``              in   [31:0]             active mask: the expected records
``dump_start_i``        in   logic              arm for a dump (capture cycle)
``abandon_i``           in   logic              the dump is abandoned
``select_start_i``      in   logic              clear the readback
``test_start_i``        in   logic              start the length count
``payload_done_o``      out  logic              C the last payload beat is taken (``E``)
``word_v_o``            out  logic              F a payload word is complete
``word_o``              out  [31:0]             F the word
``word_last_o``         out  logic              F it is word ``P - 1``
``bad_o``               out  logic              F a header of this dump mismatched
``broken_o``            out  logic              C CHAIN_BROKEN decided in this cycle
``broken_seg_o``        out  [4:0]              C its expected segment
``broken_pos_o``        out  [15:0]             C its payload word offset (abandon: words taken)
``broken_seen_o``       out  [31:0]             C the word seen (abandon: 0)
``sel_done_o``          out  logic              C the last readback beat
``readback_o``          out  [31:0]             F REG_SEL_READBACK
``test_done_o``         out  logic              C a test's end cycle
``test_bad_o``          out  logic              C the test's result is a CHAIN_LENGTH fault
``test_len_o``          out  [6:0]              C the end cycle's ``F``
``test_returned_o``     out  logic              C the end cycle's returned bit
``test_pattern_o``      out  logic              C the end cycle's pattern bit
``result_len_o``        out  [6:0]              F REG_CHAIN_LEN ``F`` (from the cycle after)
``result_returned_o``   out  logic              F REG_CHAIN_LEN returned
``result_pattern_o``    out  logic              F REG_CHAIN_LEN pattern good
``test_ended_o``        out  logic              F REG_CHAIN_LEN ended
======================= ==== ================== ===================================================

Snapshot memory (``snap_mem``)
------------------------------

Parameter ``SNAP_WORDS``; ``LineW`` is ``log2(SNAP_WORDS / 4)``.

======================= ==== ================== ===================================================
port                    dir  type               meaning
======================= ==== ================== ===================================================
``accept_i``            in   logic              accept: slot start, source
``source_i``            in   [1:0]              the trigger's source
``cap_cycle_i``         in   logic              latch the time of the capture cycle
``time_i``              in   [63:0]             time base
``mask_i``              in   [31:0]             active mask, for the header line
``stop_i``              in   logic              ``stop_when_full``
``geom_i``              in   snap_geom_t        payload words and slot lines
``word_v_i``            in   logic              a payload word (deserializer)
``word_i``              in   [31:0]             the word
``word_last_i``         in   logic              the last word: flush and write the header
``bad_i``               in   logic              BAD for the header line
``abandon_i``           in   logic              flush what was taken and write the header
``empty_i``             in   logic              REARM applied or a landing with a new mask
``rd_req_i``            in   logic              S1 window read (slave)
``rd_line_i``           in   [LineW-1:0]        its line
``rd_data_o``           out  [127:0]            S3 the line read
``done_o``              out  logic              C the header line is written (done cycle)
``full_evt_o``          out  logic              C the done cycle makes the memory full
``full_o``              out  logic              C stop mode and (``nofit`` or ``wrapped``)
``nofit_o``             out  logic              F a slot at ``next`` would pass the end
``wrapped_o``           out  logic              F a ring dump started again at line 0
``next_o``              out  [LineW:0]          F ``next``
``valid_o``             out  [LineW:0]          F ``valid``: lines written
``last_o``              out  [LineW-1:0]        F ``last``: start of the newest snapshot
``held_o``              out  [15:0]             F ``held``
``seq_o``               out  [15:0]             F sequence number of the next snapshot
======================= ==== ================== ===================================================

Configuration (``snap_cfg``) and status (``snap_status``)
---------------------------------------------------------

``snap_cfg`` (parameters ``SEGMENTS``, ``CHAIN_W``, ``SEG_W_TAB``, ``SNAP_WORDS``) is
``cmn_cfg_shadow`` with the validation of :doc:`registers` and the registered geometry:
inputs ``stg_we_i``, ``stg_cfg_i``, ``commit_i``, ``cancel_i``, ``clear_i``,
``land_en_i``; outputs ``staged_o``, ``active_o``, ``geom_o`` (F: ``pwords``, ``lines``,
``beats``, ``lanes_log2`` of the active copy, one cycle after it), ``state_o``,
``reason_o``, ``reject_err_o``, ``pending_o``, ``land_count_o`` (all F), ``landed_o`` and
``rejected_o`` (C events), as in :doc:`../common/index`.

``snap_status`` is ``cmn_status_bank`` with four codes and ``snap_viol_t`` records:
inputs ``fault_i`` (the registered events), ``rec_i`` (the record of the lowest code
enabled in ``evt_en_i``), ``evt_en_i`` (``fault_en`` of the deciding cycle, registered with
the events), ``pin_en_i`` (``fault_en`` of the active copy), ``time_i``, ``clear_i``,
``sticky_clr_i``, ``sw_trig_i``; outputs ``any_o`` (C), ``sticky_o``, ``count_o``,
``first_valid_o``, ``first_rec_o``, ``first_time_o``, ``fault_pin_o`` and ``trig_o`` (F).

Slave (``snap_slave``)
----------------------

The register map of :doc:`registers` on ``cmn_reg_front``, ``cmn_reg_decode`` and
``cmn_time_regs``. Besides the register port (``slv_req_i``, ``slv_gnt_o``,
``slv_rsp_o``) it drives, in the S1 cycle of the request: the commands (``cmd_commit_o``,
``cmd_cancel_o``, ``cmd_clear_o``, ``cmd_rearm_o``, ``cmd_sw_trig_o``, ``cmd_test_o``),
``sticky_clr_o``, the staged write (``stg_we_o``, ``stg_cfg_o``: the staged copy with the
written field merged), the time-base load (``time_load_o``, ``time_load_value_o``) and the
window read (``mem_rd_req_o``, ``mem_rd_line_o``); it reads the configuration, status,
bookkeeping and result values the tables of :doc:`registers` name, ``mem_rdata_i`` in S3,
and ``irq_event_i`` (the causes of the interrupt table); ``irq_o`` is F.
