// tcomp_slave: register map of the trace compressor on the common register front end:
// identification and the field table, commands, capture and ring status, status events, the
// time base, the configuration regions and the trace window.

module tcomp_slave
  import cmn_pkg::*;
  import cmn_reg_pkg::*;
  import tcomp_pkg::*;
  import tcomp_reg_pkg::*;
#(
    parameter  int unsigned   RECORD_W   = TC_DEF_RECORD_W,
    parameter  int unsigned   NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter  tc_field_tab_t FIELDS     = TC_DEF_FIELDS,
    parameter  int unsigned   WORD_W     = 128,
    parameter  int unsigned   RING_WORDS = 1024,
    parameter  int unsigned   SYNC_MIN   = 64,
    parameter  int unsigned   SYNC_MAX   = 512,
    localparam int unsigned   AddrW      = $clog2(RING_WORDS),
    parameter  type           slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type           slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                                             clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                                         slv_req_i,
    output logic                                             slv_gnt_o,
    output slv_rsp_t                                         slv_rsp_o,
    input  logic          [   CMN_TIME_W-1:0]                time_i,
    output logic                                             time_load_o,
    output logic          [   CMN_TIME_W-1:0]                time_load_value_o,
    output logic                                             cmd_commit_o,
    output logic                                             cmd_cancel_o,
    output logic                                             cmd_clear_o,
    output logic                                             cmd_arm_o,
    output logic                                             cmd_sw_trig_o,
    output logic                                             cmd_disarm_o,
    output logic          [TC_NUM_EVENTS-1:0]                sticky_clr_o,
    output logic                                             stg_we_o,
    output tc_cfg_t                                          stg_cfg_o,
    input  tc_cfg_t                                          staged_i,
    input  tc_cfg_t                                          active_i,
    input  cmn_commit_e                                      commit_state_i,
    input  logic          [     REASON_W-1:0]                commit_reason_i,
    input  logic                                             reject_err_i,
    input  logic                                             commit_pending_i,
    input  logic          [    CMN_EVT_W-1:0]                land_count_i,
    input  logic          [TC_NUM_EVENTS-1:0]                sticky_i,
    input  logic          [TC_NUM_EVENTS-1:0][CMN_EVT_W-1:0] count_i,
    input  logic                                             fv_valid_i,
    input  tc_event_rec_t                                    fv_i,
    input  logic          [   CMN_TIME_W-1:0]                fv_time_i,
    input  logic                                             fault_pin_i,
    input  tc_state_e                                        state_i,
    input  logic                                             draining_i,
    input  logic                                             placed_i,
    input  tc_stop_e                                         stop_cause_i,
    input  logic          [    TC_POST_W-1:0]                post_left_i,
    input  logic          [     TC_CNT_W-1:0]                records_i,
    input  logic          [     TC_CNT_W-1:0]                cycles_i,
    input  logic          [          AddrW:0]                ring_valid_i,
    input  logic          [        AddrW-1:0]                ring_wptr_i,
    input  logic          [     TC_CNT_W-1:0]                ring_words_i,
    input  logic                                             ring_wrapped_i,
    input  logic          [              8:0]                ring_tail_i,
    input  logic                                             sync_valid_i,
    input  logic          [             15:0]                sync_index_i,
    input  logic          [              7:0]                sync_bit_i,
    input  logic          [             15:0]                trig_index_i,
    input  logic          [              7:0]                trig_bit_i,
    output logic                                             ring_rd_req_o,
    output logic          [        AddrW-1:0]                ring_rd_index_o,
    input  logic          [       WORD_W-1:0]                ring_rdata_i,
    input  logic                                             evt_fault_i,
    input  logic                                             evt_frozen_i,
    input  logic                                             evt_landed_i,
    input  logic                                             evt_rejected_i,
    input  logic                                             evt_trigger_i,
    output logic                                             irq_o
);

  // -----------------------------------------------------------------------------------------
  // Address map geometry
  // -----------------------------------------------------------------------------------------
  localparam int unsigned RegAddrW = CMN_ADDR_W;
  localparam int unsigned DataW = CMN_DATA_W;
  localparam int unsigned EntryWords = WORD_W / 32;
  localparam int unsigned WordW = $clog2(EntryWords);
  localparam int unsigned HistBase = tc_hist_base(RING_WORDS, WORD_W);
  localparam int unsigned CfgOffW = $clog2(REG_CFG_REGION_WORDS);
  localparam int unsigned FixedOffW = REG_FIXED_PAGE_W;

  // -----------------------------------------------------------------------------------------
  // Front end
  // -----------------------------------------------------------------------------------------
  logic                       s1_read;
  logic                       s1_write;
  logic      [  RegAddrW-1:0] s1_addr;
  logic      [     DataW-1:0] s1_wdata;
  logic      [     DataW-1:0] fixed_value;
  logic      [     DataW-1:0] cfg_value;
  logic                       cfg_hit;
  cmn_serr_e                  rd_cause;
  cmn_serr_e                  wr_cause;
  logic                       rd_hist;
  logic      [     WordW-1:0] hist_word;
  logic                       irq_enable_we;
  logic                       irq_pending_we;
  logic      [TC_NUM_IRQ-1:0] irq_event;
  logic      [TC_NUM_IRQ-1:0] irq_enable;
  logic      [TC_NUM_IRQ-1:0] irq_pending;
  // verilator lint_off UNUSEDSIGNAL
  // The front end's own log drives the slave error interrupt; its event is not needed here.
  logic                       serr_event;
  // verilator lint_on UNUSEDSIGNAL
  cmn_serr_e                  serr_cause;
  logic      [  RegAddrW-1:0] serr_addr;
  logic      [CMN_TIME_W-1:0] serr_time;
  logic      [ CMN_EVT_W-1:0] serr_count;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FAULT] = evt_fault_i;
    irq_event[IRQ_HIST_FROZEN] = evt_frozen_i;
    irq_event[IRQ_COMMIT_LANDED] = evt_landed_i;
    irq_event[IRQ_COMMIT_REJECTED] = evt_rejected_i;
    irq_event[IRQ_TRIGGER] = evt_trigger_i;
  end

  cmn_reg_front #(
      .ADDR_W         (RegAddrW),
      .DATA_W         (DataW),
      .ID_W           (CMN_ID_W),
      .NUM_IRQ        (TC_NUM_IRQ),
      .IRQ_SLAVE_ERROR(IRQ_SLAVE_ERROR),
      .RAM_WORDS      (EntryWords),
      .slv_req_t      (slv_req_t),
      .slv_rsp_t      (slv_rsp_t)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slv_req_i       (slv_req_i),
      .slv_gnt_o       (slv_gnt_o),
      .slv_rsp_o       (slv_rsp_o),
      .s1_read_o       (s1_read),
      .s1_write_o      (s1_write),
      .s1_addr_o       (s1_addr),
      .s1_wdata_o      (s1_wdata),
      .rd_value_a_i    (fixed_value),
      .rd_value_b_i    (cfg_value),
      .rd_sel_b_i      (cfg_hit),
      .rd_cause_i      (rd_cause),
      .rd_ram_i        (rd_hist),
      .rd_word_i       (hist_word),
      .ram_rdata_i     (ring_rdata_i),
      .wr_cause_i      (wr_cause),
      .time_i          (time_i),
      .clear_i         (cmd_clear_o),
      .irq_event_i     (irq_event),
      .irq_enable_we_i (irq_enable_we),
      .irq_pending_we_i(irq_pending_we),
      .serr_event_o    (serr_event),
      .serr_cause_o    (serr_cause),
      .serr_addr_o     (serr_addr),
      .serr_time_o     (serr_time),
      .serr_count_o    (serr_count),
      .irq_enable_o    (irq_enable),
      .irq_pending_o   (irq_pending),
      .irq_o           (irq_o)
  );

  // -----------------------------------------------------------------------------------------
  // Configuration region layout (same for the staged and the active copy)
  // -----------------------------------------------------------------------------------------
  function automatic logic cfg_offset_mapped(logic [CfgOffW-1:0] offset);
    return (offset == CfgOffW'(CFG_SYNC_WORDS)) || (offset == CfgOffW'(CFG_POST_COUNT)) ||
        (offset == CfgOffW'(CFG_CTRL));
  endfunction

  function automatic logic [DataW-1:0] cfg_read(tc_cfg_t cfg, logic [CfgOffW-1:0] offset);
    logic [DataW-1:0] value;
    value = '0;
    case (offset)
      CfgOffW'(CFG_SYNC_WORDS): value[SYNC_WORDS_LSB+:SYNC_WORDS_W] = cfg.sync_words;
      CfgOffW'(CFG_POST_COUNT): value[POST_COUNT_LSB+:POST_COUNT_W] = cfg.post_count;
      CfgOffW'(CFG_CTRL): begin
        value[CTRL_TRIG_IN_EN_LSB+:CTRL_TRIG_IN_EN_W] = cfg.trig_in_en;
        value[CTRL_FAULT_EN_LSB+:CTRL_FAULT_EN_W] = cfg.fault_en;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // The staged copy with the addressed field replaced; reserved bits of the word are ignored.
  function automatic tc_cfg_t cfg_merge(tc_cfg_t cfg, logic [CfgOffW-1:0] offset,
                                        logic [DataW-1:0] wdata);
    tc_cfg_t merged;
    merged = cfg;
    case (offset)
      CfgOffW'(CFG_SYNC_WORDS): merged.sync_words = wdata[SYNC_WORDS_LSB+:SYNC_WORDS_W];
      CfgOffW'(CFG_POST_COUNT): merged.post_count = wdata[POST_COUNT_LSB+:POST_COUNT_W];
      CfgOffW'(CFG_CTRL): begin
        merged.trig_in_en = wdata[CTRL_TRIG_IN_EN_LSB];
        merged.fault_en   = wdata[CTRL_FAULT_EN_LSB+:CTRL_FAULT_EN_W];
      end
      default: merged = cfg;
    endcase
    return merged;
  endfunction

  // -----------------------------------------------------------------------------------------
  // S1 decode: fixed registers in the low page, decoded from the low address bits
  // -----------------------------------------------------------------------------------------
  logic                 low_page;
  logic [FixedOffW-1:0] fixed_off;
  logic                 fixed_known;
  logic                 fixed_wr_ok;
  logic [         31:0] ts_hi;
  logic [         31:0] fv_hi;
  logic [         31:0] serr_hi;
  logic [         31:0] load_lo;

  function automatic logic [DataW-1:0] field_word(int unsigned idx);
    logic [DataW-1:0] value;
    value = '0;
    if (idx < NUM_FIELDS) begin
      value[FIELD_WIDTH_LSB+:FIELD_WIDTH_W]   = FIELDS[idx].width;
      value[FIELD_DELTA_LSB+:FIELD_DELTA_W]   = FIELDS[idx].delta;
      value[FIELD_DWIDTH_LSB+:FIELD_DWIDTH_W] = FIELDS[idx].dwidth;
    end
    return value;
  endfunction

  always_comb begin
    fixed_known = 1'b1;
    fixed_wr_ok = 1'b0;
    fixed_value = '0;
    case (fixed_off)
      FixedOffW'(REG_MAGIC): fixed_value = TC_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value = TC_VERSION;
      FixedOffW'(REG_PARAM): begin
        fixed_value[PARAM_RECORD_W_LSB+:PARAM_RECORD_W_W] = PARAM_RECORD_W_W'(RECORD_W);
        fixed_value[PARAM_NUM_FIELDS_LSB+:PARAM_NUM_FIELDS_W] = PARAM_NUM_FIELDS_W'(NUM_FIELDS);
        fixed_value[PARAM_WORD_REGS_LSB+:PARAM_WORD_REGS_W] = PARAM_WORD_REGS_W'(EntryWords);
      end
      FixedOffW'(REG_PARAM_RING): fixed_value = RING_WORDS;
      FixedOffW'(REG_PARAM_HIST_BASE): fixed_value = HistBase;
      FixedOffW'(REG_PARAM_SYNC): begin
        fixed_value[PARAM_SYNC_MIN_LSB+:PARAM_SYNC_MIN_W] = PARAM_SYNC_MIN_W'(SYNC_MIN);
        fixed_value[PARAM_SYNC_MAX_LSB+:PARAM_SYNC_MAX_W] = PARAM_SYNC_MAX_W'(SYNC_MAX);
      end
      FixedOffW'(REG_PARAM_POST): fixed_value = TC_POST_MAX;
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_LSB+:IRQ_W] = irq_enable;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_LSB+:IRQ_W] = irq_pending;
      end
      FixedOffW'(REG_DISARM): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_STATUS): begin
        fixed_value[STATUS_STATE_LSB+:STATUS_STATE_W] = state_i;
        fixed_value[STATUS_FAULT_LSB] = fault_pin_i;
        fixed_value[STATUS_FV_VALID_LSB] = fv_valid_i;
        fixed_value[STATUS_TRIG_PLACED_LSB] = placed_i;
        fixed_value[STATUS_SYNC_VALID_LSB] = sync_valid_i;
        fixed_value[STATUS_STOP_CAUSE_LSB+:STATUS_STOP_CAUSE_W] = stop_cause_i;
        fixed_value[STATUS_WRAPPED_LSB] = ring_wrapped_i;
        fixed_value[STATUS_DRAINING_LSB] = draining_i;
      end
      FixedOffW'(REG_HIST_VALID): fixed_value = 32'(ring_valid_i);
      FixedOffW'(REG_HIST_WPTR): fixed_value = 32'(ring_wptr_i);
      FixedOffW'(REG_HIST_TRIG): begin
        fixed_value[HIST_TRIG_INDEX_LSB+:HIST_TRIG_INDEX_W] = trig_index_i;
        fixed_value[HIST_TRIG_BIT_LSB+:HIST_TRIG_BIT_W] = trig_bit_i;
        fixed_value[HIST_TRIG_PLACED_LSB] = placed_i;
      end
      FixedOffW'(REG_TIMESTAMP): fixed_value = time_i[31:0];
      FixedOffW'(REG_TIMESTAMP_HI): fixed_value = ts_hi;
      FixedOffW'(REG_TIME_LOAD_LO): begin
        fixed_wr_ok = 1'b1;
        fixed_value = load_lo;
      end
      FixedOffW'(REG_TIME_LOAD_HI): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_COMMIT_STATUS): begin
        fixed_value[COMMIT_STATUS_STATE_LSB+:COMMIT_STATUS_STATE_W] = commit_state_i;
        fixed_value[COMMIT_STATUS_REASON_LSB+:COMMIT_STATUS_REASON_W] = commit_reason_i;
        fixed_value[COMMIT_STATUS_REJECT_ERR_LSB] = reject_err_i;
      end
      FixedOffW'(REG_COMMIT_COUNT): fixed_value[COUNT_LSB+:COUNT_W] = land_count_i;
      FixedOffW'(REG_SYNC_OLDEST): begin
        fixed_value[SYNC_OLDEST_INDEX_LSB+:SYNC_OLDEST_INDEX_W] = sync_index_i;
        fixed_value[SYNC_OLDEST_BIT_LSB+:SYNC_OLDEST_BIT_W] = sync_bit_i;
        fixed_value[SYNC_OLDEST_VALID_LSB] = sync_valid_i;
      end
      FixedOffW'(REG_TAIL_BITS): fixed_value[TAIL_BITS_LSB+:TAIL_BITS_W] = ring_tail_i;
      FixedOffW'(REG_RECORDS_IN): fixed_value = records_i;
      FixedOffW'(REG_CYCLES_IN): fixed_value = cycles_i;
      FixedOffW'(REG_WORDS_WRITTEN): fixed_value = ring_words_i;
      FixedOffW'(REG_POST_LEFT): fixed_value[POST_LEFT_LSB+:POST_LEFT_W] = post_left_i;
      FixedOffW'(REG_FAULT_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[FAULT_STICKY_LSB+:FAULT_STICKY_W] = sticky_i;
      end
      FixedOffW'(REG_FV_INFO): begin
        fixed_value[FV_INFO_EVENTS_LSB+:FV_INFO_EVENTS_W] = fv_i.events;
        fixed_value[FV_INFO_VALID_LSB] = fv_valid_i;
      end
      FixedOffW'(REG_FV_WORDS): fixed_value = fv_i.words;
      FixedOffW'(REG_FV_TIME): fixed_value = fv_time_i[31:0];
      FixedOffW'(REG_FV_TIME_HI): fixed_value = fv_hi;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[SERR_INFO_CAUSE_LSB+:SERR_INFO_CAUSE_W] = serr_cause;
        fixed_value[SERR_INFO_COUNT_LSB+:SERR_INFO_COUNT_W] = serr_count;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[SERR_ADDR_LSB+:SERR_ADDR_W] = serr_addr;
      FixedOffW'(REG_SERR_TIME): fixed_value = serr_time[31:0];
      FixedOffW'(REG_SERR_TIME_HI): fixed_value = serr_hi;
      default: begin
        fixed_known = 1'b0;
        for (int unsigned code = 0; code < TC_NUM_EVENTS; code++) begin
          if (fixed_off == FixedOffW'(REG_FAULT_COUNT0 + code)) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LSB+:COUNT_W] = count_i[code];
          end
        end
        for (int unsigned idx = 0; idx < TC_MAX_FIELDS; idx++) begin
          if (fixed_off == FixedOffW'(REG_FIELD0 + idx)) begin
            fixed_known = 1'b1;
            fixed_value = field_word(idx);
          end
        end
      end
    endcase
  end

  // Region decode and error causes. A trace read is good only while stopped (IDLE, DONE).
  logic                    cfg_copy_active;
  logic      [CfgOffW-1:0] cfg_offset;
  logic      [  AddrW-1:0] hist_index;
  logic                    wr_staged;
  cmn_hist_e               hist_state;

  assign hist_state = (state_i == TC_IDLE || state_i == TC_DONE) ? CMN_HIST_FROZEN :
      CMN_HIST_RECORDING;

  cmn_reg_decode #(
      .ADDR_W     (RegAddrW),
      .HIST_DEPTH (RING_WORDS),
      .ENTRY_WORDS(EntryWords),
      .HIST_BASE  (HistBase)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s1_read_i        (s1_read),
      .s1_write_i       (s1_write),
      .s1_addr_i        (s1_addr),
      .fixed_known_i    (fixed_known),
      .fixed_wr_ok_i    (fixed_wr_ok),
      .cmd_code_i       (s1_wdata[COMMAND_CODE_LSB+:COMMAND_CODE_W]),
      .cfg_mapped_i     (cfg_offset_mapped(cfg_offset)),
      .commit_pending_i (commit_pending_i),
      .hist_state_i     (hist_state),
      .hist_valid_i     (ring_valid_i),
      .low_page_o       (low_page),
      .fixed_off_o      (fixed_off),
      .cmd_commit_o     (cmd_commit_o),
      .cmd_cancel_o     (cmd_cancel_o),
      .cmd_clear_o      (cmd_clear_o),
      .cmd_rearm_o      (cmd_arm_o),
      .cmd_sw_trig_o    (cmd_sw_trig_o),
      .irq_enable_we_o  (irq_enable_we),
      .irq_pending_we_o (irq_pending_we),
      .cfg_offset_o     (cfg_offset),
      .cfg_copy_active_o(cfg_copy_active),
      .cfg_hit_o        (cfg_hit),
      .hist_index_o     (hist_index),
      .hist_word_o      (hist_word),
      .rd_cause_o       (rd_cause),
      .rd_hist_o        (rd_hist),
      .wr_cause_o       (wr_cause),
      .wr_staged_o      (wr_staged)
  );

  assign cfg_value = cfg_read(cfg_copy_active ? active_i : staged_i, cfg_offset);

  // Writes of this map's own registers, decoded straight from the low-page bits; the write's
  // error cause comes from the decode, and a write with a cause acts on nothing.
  logic wr_sticky;
  logic wr_disarm;

  assign wr_sticky = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY));
  assign wr_disarm = low_page && (fixed_off == FixedOffW'(REG_DISARM));

  assign sticky_clr_o = (s1_write && wr_sticky) ? s1_wdata[FAULT_STICKY_LSB+:FAULT_STICKY_W] : '0;
  assign cmd_disarm_o = s1_write && wr_disarm && s1_wdata[DISARM_GO_LSB];

  assign stg_we_o = s1_write && wr_staged;
  assign stg_cfg_o = cfg_merge(staged_i, cfg_offset, s1_wdata);

  assign ring_rd_req_o = s1_read && rd_hist;
  assign ring_rd_index_o = hist_index;

  // -----------------------------------------------------------------------------------------
  // Load register and high-word latches of the 64-bit values
  // -----------------------------------------------------------------------------------------
  cmn_time_regs #(
      .FV_TIME_OFF(REG_FV_TIME)
  ) u_time_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s1_read_i        (s1_read),
      .s1_write_i       (s1_write),
      .low_page_i       (low_page),
      .fixed_off_i      (fixed_off),
      .s1_wdata_i       (s1_wdata),
      .time_hi_i        (time_i[63:32]),
      .fv_time_hi_i     (fv_time_i[63:32]),
      .serr_time_hi_i   (serr_time[63:32]),
      .ts_hi_o          (ts_hi),
      .fv_hi_o          (fv_hi),
      .serr_hi_o        (serr_hi),
      .load_lo_o        (load_lo),
      .time_load_o      (time_load_o),
      .time_load_value_o(time_load_value_o)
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

  // One request per cycle: at most one command, staged write, W1C, load or trace read.
  a_one_action :
  assert property ($onehot0(
      {
        cmd_commit_o,
        cmd_cancel_o,
        cmd_clear_o,
        cmd_arm_o,
        cmd_sw_trig_o,
        cmd_disarm_o,
        stg_we_o,
        |sticky_clr_o,
        time_load_o,
        ring_rd_req_o
      }
  ));
  // A dropped write acts on nothing; a trace read only while stopped.
  a_bad_write_no_action :
  assert property (s1_write && wr_cause != CMN_SERR_NONE |-> !stg_we_o &&
                   sticky_clr_o == '0 && !time_load_o && !cmd_disarm_o);
  a_trace_read_stopped :
  assert property (ring_rd_req_o |-> state_i == TC_IDLE || state_i == TC_DONE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
