// snap_ctrl: controller of the state snapshot chain: the whole block but the segments. Its
// parameters are the expected chain; its chain ports drive the first segment and take the
// last one's token and beat, so any arrangement of snap_seg can be linked to it.

module snap_ctrl
  import cmn_pkg::*;
  import snap_pkg::*;
  import snap_reg_pkg::*;
#(
    parameter int unsigned  SEGMENTS   = SNAP_SEGMENTS,
    parameter int unsigned  CHAIN_W    = SNAP_CHAIN_W,
    parameter snap_w_tab_t  SEG_W_TAB  = snap_uniform_w(SNAP_SEGW_W'(SNAP_SEG_W)),
    parameter snap_id_tab_t SEG_ID_TAB = snap_default_ids(),
    parameter int unsigned  SNAP_WORDS = SNAP_DEF_WORDS,
    parameter type          slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter type          slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                    clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                    trig_i,
    input  slv_req_t                slv_req_i,
    output logic                    slv_gnt_o,
    output slv_rsp_t                slv_rsp_o,
    output logic                    trig_o,
    output logic                    fault_o,
    output logic                    irq_o,
    output snap_ctl_t               chain_ctl_o,
    output logic      [CHAIN_W-1:0] chain_head_o,
    input  snap_ctl_t               chain_ctl_i,
    input  logic      [CHAIN_W-1:0] chain_tail_i
);

  // -------------------------------------------------------------------------------------------
  // Elaboration checks of the expected chain
  // -------------------------------------------------------------------------------------------
  localparam int unsigned Lines = SNAP_WORDS / SNAP_LINE_WORDS;
  localparam int unsigned LineW = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int BadWidth = snap_bad_width(SEG_W_TAB, SEGMENTS);
  localparam snap_cfg_t CfgReset = snap_cfg_reset(SEGMENTS, 6'(CHAIN_W));

  if (SEGMENTS < 1 || SEGMENTS > SNAP_MAX_SEGMENTS) begin : gen_bad_segments
    $fatal(1, "snap_ctrl: SEGMENTS must be 1 to 32");
  end
  if (CHAIN_W < 1 || CHAIN_W > SNAP_MAX_CHAIN_W || (CHAIN_W & (CHAIN_W - 1)) != 0)
  begin : gen_bad_chain_w
    $fatal(1, "snap_ctrl: CHAIN_W must be 1, 2, 4, 8, 16 or 32");
  end
  if (BadWidth >= 0) begin : gen_bad_width
    $fatal(1, "snap_ctrl: SEG_W_TAB entry %0d is outside 1 to 512", BadWidth);
  end
  if (SNAP_WORDS < 8 || SNAP_WORDS > 16384 || (SNAP_WORDS & (SNAP_WORDS - 1)) != 0)
  begin : gen_bad_words
    $fatal(1, "snap_ctrl: SNAP_WORDS must be a power of two from 8 to 16384");
  end
  if (snap_full_lines(SEG_W_TAB, SEGMENTS) > Lines) begin : gen_bad_fit
    $fatal(1, "snap_ctrl: a snapshot of all segments does not fit SNAP_WORDS");
  end

  // -------------------------------------------------------------------------------------------
  // Time base, configuration
  // -------------------------------------------------------------------------------------------
  logic [CMN_TIME_W-1:0] time_now;
  logic                  time_load;
  logic [CMN_TIME_W-1:0] time_load_value;

  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_load_value),
      .time_o      (time_now)
  );

  logic                              cmd_commit;
  logic                              cmd_cancel;
  logic                              cmd_clear;
  logic                              cmd_rearm;
  logic                              cmd_sw_trig;
  logic                              cmd_test;
  logic        [SNAP_NUM_FAULTS-1:0] sticky_clr;
  logic                              stg_we;
  snap_cfg_t                         stg_cfg;
  snap_cfg_t                         staged;
  snap_cfg_t                         active;
  snap_geom_t                        geom;
  cmn_commit_e                       commit_state;
  logic        [  SNAP_REASON_W-1:0] commit_reason;
  logic                              reject_err;
  logic                              commit_pending;
  logic        [      CMN_EVT_W-1:0] land_count;
  logic                              landed;
  logic                              rejected;
  logic                              land_en;

  snap_cfg #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (SEG_W_TAB),
      .SNAP_WORDS(SNAP_WORDS)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we),
      .stg_cfg_i   (stg_cfg),
      .commit_i    (cmd_commit),
      .cancel_i    (cmd_cancel),
      .clear_i     (cmd_clear),
      .land_en_i   (land_en),
      .staged_o    (staged),
      .active_o    (active),
      .geom_o      (geom),
      .state_o     (commit_state),
      .reason_o    (commit_reason),
      .reject_err_o(reject_err),
      .pending_o   (commit_pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  // -------------------------------------------------------------------------------------------
  // Sequencer, deserializer, memory
  // -------------------------------------------------------------------------------------------
  logic                    mem_full;
  logic                    sel_done;
  logic                    test_done;
  logic                    payload_done;
  logic                    snap_done;
  logic                    accept;
  logic [             1:0] source;
  logic                    cap_cycle;
  logic                    missed;
  logic                    refused;
  logic [SNAP_NUM_SRC-1:0] sources;
  logic                    select_start;
  logic                    rearm_apply;
  logic                    test_start;
  logic                    dump_start;
  logic                    abandon;
  logic                    select_timeout;
  logic                    running;
  logic                    selecting;
  logic                    testing;
  logic                    rearm_pend;
  logic                    test_pend;
  logic [SNAP_BEATS_W-1:0] dump_cycles;

  snap_seq #(
      .SEGMENTS(SEGMENTS),
      .CHAIN_W (CHAIN_W)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trig_i          (trig_i),
      .sw_trig_i       (cmd_sw_trig),
      .test_cmd_i      (cmd_test),
      .rearm_cmd_i     (cmd_rearm),
      .landed_i        (landed),
      .staged_i        (staged),
      .active_i        (active),
      .geom_i          (geom),
      .mem_full_i      (mem_full),
      .sel_done_i      (sel_done),
      .test_done_i     (test_done),
      .payload_done_i  (payload_done),
      .snap_done_i     (snap_done),
      .chain_ctl_o     (chain_ctl_o),
      .chain_head_o    (chain_head_o),
      .land_en_o       (land_en),
      .accept_o        (accept),
      .source_o        (source),
      .cap_cycle_o     (cap_cycle),
      .missed_o        (missed),
      .refused_o       (refused),
      .sources_o       (sources),
      .select_start_o  (select_start),
      .rearm_apply_o   (rearm_apply),
      .test_start_o    (test_start),
      .dump_start_o    (dump_start),
      .abandon_o       (abandon),
      .select_timeout_o(select_timeout),
      .running_o       (running),
      .selecting_o     (selecting),
      .testing_o       (testing),
      .rearm_pend_o    (rearm_pend),
      .test_pend_o     (test_pend),
      .dump_cycles_o   (dump_cycles)
  );

  logic                      word_v;
  logic [              31:0] word;
  logic                      word_last;
  logic                      bad;
  logic                      broken;
  logic [SNAP_SEG_IDX_W-1:0] broken_seg;
  logic [              15:0] broken_pos;
  logic [              31:0] broken_seen;
  logic [              31:0] readback;
  logic                      test_bad;
  logic [    SNAP_LEN_W-1:0] test_len;
  logic                      test_returned;
  logic                      test_pattern;
  logic [    SNAP_LEN_W-1:0] result_len;
  logic                      result_returned;
  logic                      result_pattern;
  logic                      test_ended;

  snap_deser #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (SEG_W_TAB),
      .SEG_ID_TAB(SEG_ID_TAB)
  ) u_deser (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chain_ctl_i      (chain_ctl_i),
      .chain_tail_i     (chain_tail_i),
      .geom_i           (geom),
      .mask_i           (active.mask),
      .dump_start_i     (dump_start),
      .abandon_i        (abandon),
      .select_start_i   (select_start),
      .test_start_i     (test_start),
      .payload_done_o   (payload_done),
      .word_v_o         (word_v),
      .word_o           (word),
      .word_last_o      (word_last),
      .bad_o            (bad),
      .broken_o         (broken),
      .broken_seg_o     (broken_seg),
      .broken_pos_o     (broken_pos),
      .broken_seen_o    (broken_seen),
      .sel_done_o       (sel_done),
      .readback_o       (readback),
      .test_done_o      (test_done),
      .test_bad_o       (test_bad),
      .test_len_o       (test_len),
      .test_returned_o  (test_returned),
      .test_pattern_o   (test_pattern),
      .result_len_o     (result_len),
      .result_returned_o(result_returned),
      .result_pattern_o (result_pattern),
      .test_ended_o     (test_ended)
  );

  logic                          mem_rd_req;
  logic [             LineW-1:0] mem_rd_line;
  logic [SNAP_LINE_WORDS*32-1:0] mem_rdata;
  logic                          full_evt;
  // The two flags are shown together as full and wrapped; nofit alone is not a register.
  // verilator lint_off UNUSEDSIGNAL
  logic                          mem_nofit;
  // verilator lint_on UNUSEDSIGNAL
  logic                          mem_wrapped;
  logic [               LineW:0] mem_next;
  logic [               LineW:0] mem_valid;
  logic [             LineW-1:0] mem_last;
  logic [                  15:0] held;
  logic [                  15:0] seq_num;

  snap_mem #(
      .SNAP_WORDS(SNAP_WORDS)
  ) u_mem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (accept),
      .source_i   (source),
      .cap_cycle_i(cap_cycle),
      .time_i     (time_now),
      .mask_i     (active.mask),
      .stop_i     (active.stop_when_full),
      .geom_i     (geom),
      .word_v_i   (word_v),
      .word_i     (word),
      .word_last_i(word_last),
      .bad_i      (bad),
      .abandon_i  (abandon),
      .empty_i    (rearm_apply || select_start),
      .rd_req_i   (mem_rd_req),
      .rd_line_i  (mem_rd_line),
      .rd_data_o  (mem_rdata),
      .done_o     (snap_done),
      .full_evt_o (full_evt),
      .full_o     (mem_full),
      .nofit_o    (mem_nofit),
      .wrapped_o  (mem_wrapped),
      .next_o     (mem_next),
      .valid_o    (mem_valid),
      .last_o     (mem_last),
      .held_o     (held),
      .seq_o      (seq_num)
  );

  // -------------------------------------------------------------------------------------------
  // Fault events: registered one cycle after they are decided, with their records and with the
  // enables active in the deciding cycle. That registered copy gates the events in the status
  // bank and picks the record, so a COMMIT landing at the end of the deciding cycle neither
  // drops an enabled fault nor keeps a disabled one. The pin mask takes the active copy, so
  // that fault_o follows a COMMIT landing at the end of cycle X from X + 2. In a cycle with
  // several enabled ones the record is the lowest code's.
  // -------------------------------------------------------------------------------------------
  logic       [SNAP_NUM_FAULTS-1:0] fault_q;
  logic       [SNAP_NUM_FAULTS-1:0] fault_en_q;
  snap_viol_t                       broken_rec_q;
  snap_viol_t                       length_rec_q;
  snap_viol_t                       trig_rec_q;
  snap_viol_t                       fault_rec;
  logic       [SNAP_NUM_FAULTS-1:0] fault_enabled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q    <= '0;
      fault_en_q <= CfgReset.fault_en;
    end else begin
      fault_q[SF_CHAIN_BROKEN] <= broken;
      fault_q[SF_CHAIN_LENGTH] <= test_bad || select_timeout;
      fault_q[SF_TRIG_MISSED]  <= missed;
      fault_q[SF_TRIG_FULL]    <= refused;
      fault_en_q               <= active.fault_en;
    end
  end

  always_ff @(posedge clk_i) begin
    broken_rec_q <= '{
        code: 2'(SF_CHAIN_BROKEN),
        seg: broken_seg,
        pos: broken_pos,
        seen: broken_seen
    };
    length_rec_q <= '{
        code: 2'(SF_CHAIN_LENGTH),
        seg: '0,
        pos: select_timeout ? '0 : 16'(test_len),
        seen: select_timeout ? '0 : {30'd0, test_pattern, test_returned}
    };
    trig_rec_q <= '{
        code: refused ? 2'(SF_TRIG_FULL) : 2'(SF_TRIG_MISSED),
        seg: '0,
        pos: '0,
        seen: 32'(sources)
    };
  end

  assign fault_enabled = fault_q & fault_en_q;

  always_comb begin
    if (fault_enabled[SF_CHAIN_BROKEN]) begin
      fault_rec = broken_rec_q;
    end else if (fault_enabled[SF_CHAIN_LENGTH]) begin
      fault_rec = length_rec_q;
    end else begin
      fault_rec = trig_rec_q;
    end
  end

  logic                                            fault_any;
  logic       [SNAP_NUM_FAULTS-1:0]                sticky;
  logic       [SNAP_NUM_FAULTS-1:0][CMN_EVT_W-1:0] counts;
  logic                                            fv_valid;
  snap_viol_t                                      fv_rec;
  logic       [     CMN_TIME_W-1:0]                fv_time;

  snap_status u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_q),
      .rec_i        (fault_rec),
      .evt_en_i     (fault_en_q),
      .pin_en_i     (active.fault_en),
      .time_i       (time_now),
      .clear_i      (cmd_clear),
      .sticky_clr_i (sticky_clr),
      .sw_trig_i    (cmd_sw_trig),
      .any_o        (fault_any),
      .sticky_o     (sticky),
      .count_o      (counts),
      .first_valid_o(fv_valid),
      .first_rec_o  (fv_rec),
      .first_time_o (fv_time),
      .fault_pin_o  (fault_o),
      .trig_o       (trig_o)
  );

  // -------------------------------------------------------------------------------------------
  // Slave
  // -------------------------------------------------------------------------------------------
  logic [SNAP_NUM_IRQ-1:0] irq_event;

  always_comb begin
    irq_event = '0;
    irq_event[cmn_reg_pkg::IRQ_FAULT] = fault_any;
    irq_event[IRQ_SNAP_DONE] = snap_done;
    irq_event[cmn_reg_pkg::IRQ_COMMIT_LANDED] = landed;
    irq_event[cmn_reg_pkg::IRQ_COMMIT_REJECTED] = rejected;
    irq_event[IRQ_TEST_DONE] = test_done;
    irq_event[IRQ_MEM_FULL] = full_evt;
  end

  snap_slave #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (SEG_W_TAB),
      .SEG_ID_TAB(SEG_ID_TAB),
      .SNAP_WORDS(SNAP_WORDS),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_slave (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slv_req_i        (slv_req_i),
      .slv_gnt_o        (slv_gnt_o),
      .slv_rsp_o        (slv_rsp_o),
      .time_i           (time_now),
      .time_load_o      (time_load),
      .time_load_value_o(time_load_value),
      .cmd_commit_o     (cmd_commit),
      .cmd_cancel_o     (cmd_cancel),
      .cmd_clear_o      (cmd_clear),
      .cmd_rearm_o      (cmd_rearm),
      .cmd_sw_trig_o    (cmd_sw_trig),
      .cmd_test_o       (cmd_test),
      .sticky_clr_o     (sticky_clr),
      .stg_we_o         (stg_we),
      .stg_cfg_o        (stg_cfg),
      .staged_i         (staged),
      .active_i         (active),
      .geom_i           (geom),
      .commit_state_i   (commit_state),
      .commit_reason_i  (commit_reason),
      .reject_err_i     (reject_err),
      .commit_pending_i (commit_pending),
      .land_count_i     (land_count),
      .sticky_i         (sticky),
      .count_i          (counts),
      .fv_valid_i       (fv_valid),
      .fv_i             (fv_rec),
      .fv_time_i        (fv_time),
      .fault_pin_i      (fault_o),
      .running_i        (running),
      .selecting_i      (selecting),
      .testing_i        (testing),
      .full_i           (mem_full),
      .wrapped_i        (mem_wrapped),
      .rearm_pend_i     (rearm_pend),
      .test_pend_i      (test_pend),
      .mem_valid_i      (mem_valid),
      .mem_next_i       (mem_next),
      .mem_last_i       (mem_last),
      .held_i           (held),
      .seq_i            (seq_num),
      .dump_cycles_i    (dump_cycles),
      .test_len_i       (result_len),
      .test_returned_i  (result_returned),
      .test_pattern_i   (result_pattern),
      .test_ended_i     (test_ended),
      .readback_i       (readback),
      .mem_rd_req_o     (mem_rd_req),
      .mem_rd_line_o    (mem_rd_line),
      .mem_rdata_i      (mem_rdata),
      .irq_event_i      (irq_event),
      .irq_o            (irq_o)
  );

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // A commit never lands during a pass; a dump completes only while running.
  a_land_idle :
  assert property (landed |-> !running && !selecting && !testing);
  a_done_running :
  assert property (snap_done |-> running);
  a_outputs_known :
  assert property (!$isunknown({trig_o, fault_o, irq_o, slv_gnt_o, chain_ctl_o}));
  // The events reach the bank under the enables of their deciding cycle, and the record and
  // the bank's event gate use that one copy: the record is always of an enabled code.
  a_evt_en_deciding :
  assert property (1'b1 |=> fault_en_q == $past(active.fault_en));
  a_record_enabled :
  assert property (fault_any == (fault_enabled != '0) &&
                   (!fault_any || fault_enabled[fault_rec.code]));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
