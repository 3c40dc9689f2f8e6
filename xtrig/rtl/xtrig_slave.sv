// xtrig_slave: register map of the cross-trigger matrix on the common register front end:
// identification and parameters, commands and software pulses, status, counters, first-event
// times, the first-violation record, the time base, the configuration regions, the log window.

module xtrig_slave
  import cmn_pkg::*;
  import cmn_reg_pkg::*;
  import xtrig_pkg::*;
  import xtrig_reg_pkg::*;
#(
    parameter  int unsigned        PORTS      = XT_PORTS,
    parameter  int unsigned        CHANNELS   = XT_CHANNELS,
    parameter  int unsigned        EXT_IN     = XT_EXT_IN,
    parameter  int unsigned        EXT_OUT    = XT_EXT_OUT,
    parameter  logic        [15:0] PORT_ASYNC = XT_PORT_ASYNC,
    parameter  int unsigned        LOG_DEPTH  = XT_LOG_DEPTH,
    localparam int unsigned        PosW       = $clog2(LOG_DEPTH),
    parameter  type                slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type                slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                                           clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                                       slv_req_i,
    output logic                                           slv_gnt_o,
    output slv_rsp_t                                       slv_rsp_o,
    input  logic        [  CMN_TIME_W-1:0]                 time_i,
    output logic                                           time_load_o,
    output logic        [  CMN_TIME_W-1:0]                 time_load_value_o,
    output logic                                           cmd_commit_o,
    output logic                                           cmd_cancel_o,
    output logic                                           cmd_clear_o,
    output logic                                           cmd_rearm_o,
    output logic        [    CHANNELS-1:0]                 sw_pulse_o,
    output logic        [XT_NUM_CODES-1:0]                 sticky_clr_o,
    output logic                                           stg_we_o,
    output xtrig_cfg_t                                     stg_cfg_o,
    input  xtrig_cfg_t                                     staged_i,
    input  xtrig_cfg_t                                     active_i,
    input  cmn_commit_e                                    commit_state_i,
    input  logic        [ XT_REASON_W-1:0]                 commit_reason_i,
    input  logic                                           reject_err_i,
    input  logic                                           commit_pending_i,
    input  logic        [   CMN_EVT_W-1:0]                 land_count_i,
    input  logic        [XT_NUM_CODES-1:0]                 sticky_i,
    input  logic        [XT_NUM_CODES-1:0][ CMN_EVT_W-1:0] fault_count_i,
    input  logic                                           fv_valid_i,
    input  logic        [XT_NUM_CODES-1:0]                 fv_rec_i,
    input  logic        [  CMN_TIME_W-1:0]                 fv_time_i,
    input  logic                                           fault_pin_i,
    input  cmn_hist_e                                      log_state_i,
    input  logic        [          PosW:0]                 log_valid_i,
    input  logic                                           log_lost_i,
    output logic                                           log_rd_req_o,
    output logic        [        PosW-1:0]                 log_rd_index_o,
    input  logic        [  XT_ENTRY_W-1:0]                 log_rdata_i,
    input  logic        [       PORTS-1:0]                 port_up_i,
    input  logic        [  XT_NUM_OUT-1:0]                 spent_i,
    input  logic        [       PORTS-1:0]                 first_valid_i,
    input  logic        [       PORTS-1:0][CMN_TIME_W-1:0] first_time_i,
    input  logic        [       PORTS-1:0][ CMN_EVT_W-1:0] in_trig_i,
    input  logic        [       PORTS-1:0][ CMN_EVT_W-1:0] in_fault_i,
    input  logic        [       PORTS-1:0][ CMN_EVT_W-1:0] in_merged_i,
    input  logic        [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_fired_i,
    input  logic        [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_merged_i,
    input  logic                                           evt_fault_i,
    input  logic                                           evt_frozen_i,
    input  logic                                           evt_landed_i,
    input  logic                                           evt_rejected_i,
    input  logic                                           evt_first_i,
    output logic                                           irq_o
);

  localparam int unsigned AddrW = CMN_ADDR_W;
  localparam int unsigned DataW = CMN_DATA_W;
  localparam int unsigned WordW = $clog2(XT_ENTRY_WORDS);
  localparam int unsigned CfgOffW = $clog2(REG_CFG_REGION_WORDS);
  localparam int unsigned FixedOffW = REG_FIXED_PAGE_W;
  localparam int unsigned MergedWords = (PORTS + 1) / 2;

  // -----------------------------------------------------------------------------------------
  // Front end
  // -----------------------------------------------------------------------------------------
  logic                       s1_read;
  logic                       s1_write;
  logic      [     AddrW-1:0] s1_addr;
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
  logic      [XT_NUM_IRQ-1:0] irq_event;
  logic      [XT_NUM_IRQ-1:0] irq_enable;
  logic      [XT_NUM_IRQ-1:0] irq_pending;
  // The front end's error event is already in the log and the interrupt it raises.
  // verilator lint_off UNUSEDSIGNAL
  logic                       serr_event;
  // verilator lint_on UNUSEDSIGNAL
  cmn_serr_e                  serr_cause;
  logic      [     AddrW-1:0] serr_addr;
  logic      [CMN_TIME_W-1:0] serr_time;
  logic      [ CMN_EVT_W-1:0] serr_count;
  logic                       cmd_sw_trig;

  always_comb begin
    irq_event                      = '0;
    irq_event[IRQ_FAULT]           = evt_fault_i;
    irq_event[IRQ_HIST_FROZEN]     = evt_frozen_i;
    irq_event[IRQ_COMMIT_LANDED]   = evt_landed_i;
    irq_event[IRQ_COMMIT_REJECTED] = evt_rejected_i;
    irq_event[XT_IRQ_FIRST_EVENT]  = evt_first_i;
  end

  cmn_reg_front #(
      .ADDR_W         (AddrW),
      .DATA_W         (DataW),
      .ID_W           (CMN_ID_W),
      .NUM_IRQ        (XT_NUM_IRQ),
      .IRQ_SLAVE_ERROR(IRQ_SLAVE_ERROR),
      .RAM_WORDS      (XT_ENTRY_WORDS),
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
      .ram_rdata_i     (log_rdata_i),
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
  // Configuration region layout (the staged and the active copy alike)
  // -----------------------------------------------------------------------------------------
  function automatic logic in_range(logic [CfgOffW-1:0] offset, int unsigned base,
                                    int unsigned count);
    return (32'(offset) >= base) && (32'(offset) < base + count);
  endfunction

  function automatic logic cfg_offset_mapped(logic [CfgOffW-1:0] offset);
    return (offset == CfgOffW'(CFG_CTRL)) || (offset == CfgOffW'(CFG_EXT_FILTER)) ||
        in_range(offset, CFG_IN_MAP0, PORTS) || in_range(offset, CFG_EXT_CFG0, EXT_IN) ||
        in_range(offset, CFG_OUT_CFG0, PORTS) || in_range(offset, CFG_OUT_EXT_CFG0, EXT_OUT);
  endfunction

  // An output word reads three fields of the struct.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DataW-1:0] out_word(xtrig_cfg_t cfg, int unsigned out);
    logic [DataW-1:0] value;
    value = '0;
    value[OUT_DELAY_LSB+:OUT_DELAY_W] = cfg.out_delay[out];
    value[OUT_ONESHOT_LSB] = cfg.out_oneshot[out];
    value[OUT_MAP_LSB+:CHANS_W] = cfg.out_map[out];
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [DataW-1:0] cfg_read(xtrig_cfg_t cfg, logic [CfgOffW-1:0] offset);
    logic [DataW-1:0] value;
    value = '0;
    if (offset == CfgOffW'(CFG_CTRL)) begin
      value[CTRL_FAULT_EN_LSB+:CTRL_FAULT_EN_W] = cfg.fault_en;
      value[CTRL_GATE_LSB+:CHANS_W] = cfg.gate;
      value[CTRL_LOG_FREEZE_LSB+:CTRL_LOG_FREEZE_W] = cfg.log_freeze;
    end
    if (offset == CfgOffW'(CFG_EXT_FILTER)) begin
      value[EXT_FILTER_LSB+:EXT_FILTER_W] = cfg.ext_filter;
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (32'(offset) == CFG_IN_MAP0 + port) begin
        value[IN_TRIG_LSB+:CHANS_W]  = cfg.in_trig[port];
        value[IN_FAULT_LSB+:CHANS_W] = cfg.in_fault[port];
      end
      if (32'(offset) == CFG_OUT_CFG0 + port) begin
        value = out_word(cfg, port);
      end
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      if (32'(offset) == CFG_EXT_CFG0 + ext) begin
        value[EXT_MAP_LSB+:CHANS_W] = cfg.ext_map[ext];
        value[EXT_RISE_LSB] = cfg.ext_rise[ext];
        value[EXT_FALL_LSB] = cfg.ext_fall[ext];
      end
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      if (32'(offset) == CFG_OUT_EXT_CFG0 + ext) begin
        value = out_word(cfg, XT_EXT_OUT_BASE + ext);
      end
    end
    return value;
  endfunction

  // The staged copy with the addressed word's fields replaced; reserved bits are ignored.
  function automatic xtrig_cfg_t cfg_merge(xtrig_cfg_t cfg, logic [CfgOffW-1:0] offset,
                                           logic [DataW-1:0] wdata);
    xtrig_cfg_t merged;
    merged = cfg;
    if (offset == CfgOffW'(CFG_CTRL)) begin
      merged.fault_en   = wdata[CTRL_FAULT_EN_LSB+:CTRL_FAULT_EN_W];
      merged.gate       = wdata[CTRL_GATE_LSB+:CHANS_W];
      merged.log_freeze = wdata[CTRL_LOG_FREEZE_LSB+:CTRL_LOG_FREEZE_W];
    end
    if (offset == CfgOffW'(CFG_EXT_FILTER)) begin
      merged.ext_filter = wdata[EXT_FILTER_LSB+:EXT_FILTER_W];
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (32'(offset) == CFG_IN_MAP0 + port) begin
        merged.in_trig[port]  = wdata[IN_TRIG_LSB+:CHANS_W];
        merged.in_fault[port] = wdata[IN_FAULT_LSB+:CHANS_W];
      end
      if (32'(offset) == CFG_OUT_CFG0 + port) begin
        merged.out_delay[port]   = wdata[OUT_DELAY_LSB+:OUT_DELAY_W];
        merged.out_oneshot[port] = wdata[OUT_ONESHOT_LSB];
        merged.out_map[port]     = wdata[OUT_MAP_LSB+:CHANS_W];
      end
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      if (32'(offset) == CFG_EXT_CFG0 + ext) begin
        merged.ext_map[ext]  = wdata[EXT_MAP_LSB+:CHANS_W];
        merged.ext_rise[ext] = wdata[EXT_RISE_LSB];
        merged.ext_fall[ext] = wdata[EXT_FALL_LSB];
      end
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      if (32'(offset) == CFG_OUT_EXT_CFG0 + ext) begin
        merged.out_delay[XT_EXT_OUT_BASE+ext]   = wdata[OUT_DELAY_LSB+:OUT_DELAY_W];
        merged.out_oneshot[XT_EXT_OUT_BASE+ext] = wdata[OUT_ONESHOT_LSB];
        merged.out_map[XT_EXT_OUT_BASE+ext]     = wdata[OUT_MAP_LSB+:CHANS_W];
      end
    end
    return merged;
  endfunction

  // -----------------------------------------------------------------------------------------
  // S1 decode of the fixed page, from the low address bits
  // -----------------------------------------------------------------------------------------
  logic                 low_page;
  logic [FixedOffW-1:0] fixed_off;
  logic                 fixed_known;
  logic                 fixed_wr_ok;
  logic [         31:0] ts_hi;
  logic [         31:0] fv_hi;
  logic [         31:0] serr_hi;
  logic [         31:0] load_lo;
  logic [         31:0] first_hi_q;
  logic [         15:0] port_up_word;
  logic [         15:0] first_valid_word;

  assign port_up_word     = 16'(port_up_i);
  assign first_valid_word = 16'(first_valid_i);

  always_comb begin
    fixed_known = 1'b1;
    fixed_wr_ok = 1'b0;
    fixed_value = '0;
    case (fixed_off)
      FixedOffW'(REG_MAGIC): fixed_value = XT_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value = XT_VERSION;
      FixedOffW'(REG_PARAM): begin
        fixed_value[PARAM_PORTS_LSB+:PARAM_PORTS_W] = PARAM_PORTS_W'(PORTS);
        fixed_value[PARAM_CHANNELS_LSB+:PARAM_CHANNELS_W] = PARAM_CHANNELS_W'(CHANNELS);
        fixed_value[PARAM_EXT_IN_LSB+:PARAM_EXT_IN_W] = PARAM_EXT_IN_W'(EXT_IN);
        fixed_value[PARAM_EXT_OUT_LSB+:PARAM_EXT_OUT_W] = PARAM_EXT_OUT_W'(EXT_OUT);
      end
      FixedOffW'(REG_PARAM_ASYNC): fixed_value = 32'(PORT_ASYNC);
      FixedOffW'(REG_PARAM_LOG): begin
        fixed_value[PARAM_LOG_DEPTH_LSB+:PARAM_LOG_DEPTH_W] = PARAM_LOG_DEPTH_W'(LOG_DEPTH);
        fixed_value[PARAM_LOG_ENTRY_WORDS_LSB+:PARAM_LOG_ENTRY_WORDS_W] =
            PARAM_LOG_ENTRY_WORDS_W'(XT_ENTRY_WORDS);
        fixed_value[PARAM_LOG_CODES_LSB+:PARAM_LOG_CODES_W] = PARAM_LOG_CODES_W'(XT_NUM_CODES);
      end
      FixedOffW'(REG_PARAM_LOG_BASE): fixed_value = XT_LOG_BASE;
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_W-1:0] = irq_enable;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_W-1:0] = irq_pending;
      end
      FixedOffW'(REG_SW_PULSE): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_STATUS): begin
        fixed_value[STATUS_HIST_STATE_LSB+:STATUS_HIST_STATE_W] = log_state_i;
        fixed_value[STATUS_FAULT_LSB] = fault_pin_i;
        fixed_value[STATUS_FV_VALID_LSB] = fv_valid_i;
        fixed_value[STATUS_TRIG_PLACED_LSB] = log_valid_i != '0;
        fixed_value[STATUS_LOG_LOST_LSB] = log_lost_i;
        fixed_value[STATUS_PORT_UP_LSB+:STATUS_PORT_UP_W] = port_up_word;
      end
      FixedOffW'(REG_HIST_VALID): fixed_value = 32'(log_valid_i);
      FixedOffW'(REG_HIST_WPTR): fixed_value = 32'(log_valid_i);
      FixedOffW'(REG_HIST_TRIG): fixed_value[HIST_TRIG_PLACED_LSB] = log_valid_i != '0;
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
      FixedOffW'(REG_COMMIT_COUNT): fixed_value[COUNT_LO_LSB+:COUNT_W] = land_count_i;
      FixedOffW'(REG_FAULT_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[XT_NUM_CODES-1:0] = sticky_i;
      end
      FixedOffW'(REG_FV_INFO): begin
        fixed_value[FV_INFO_FAULTS_LSB+:FV_INFO_FAULTS_W] = fv_rec_i;
        fixed_value[FV_INFO_VALID_LSB] = fv_valid_i;
      end
      FixedOffW'(REG_FV_TIME): fixed_value = fv_time_i[31:0];
      FixedOffW'(REG_FV_TIME_HI): fixed_value = fv_hi;
      FixedOffW'(REG_ONESHOT_SPENT): begin
        fixed_value[SPENT_PORTS_LSB+:XT_MAX_PORTS] = spent_i[XT_MAX_PORTS-1:0];
        fixed_value[SPENT_EXT_LSB+:XT_MAX_EXT] = spent_i[XT_EXT_OUT_BASE+:XT_MAX_EXT];
      end
      FixedOffW'(REG_FIRST_VALID): fixed_value[15:0] = first_valid_word;
      FixedOffW'(REG_FIRST_TIME_HI): fixed_value = first_hi_q;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[SERR_INFO_CAUSE_LSB+:SERR_INFO_CAUSE_W] = serr_cause;
        fixed_value[SERR_INFO_COUNT_LSB+:SERR_INFO_COUNT_W] = serr_count;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[AddrW-1:0] = serr_addr;
      FixedOffW'(REG_SERR_TIME): fixed_value = serr_time[31:0];
      FixedOffW'(REG_SERR_TIME_HI): fixed_value = serr_hi;
      default: begin
        fixed_known = 1'b0;
        for (int unsigned code = 0; code < XT_NUM_CODES; code++) begin
          if (32'(fixed_off) == REG_FAULT_COUNT0 + code) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LO_LSB+:COUNT_W] = fault_count_i[code];
          end
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (32'(fixed_off) == REG_FIRST_TIME_LO0 + port) begin
            fixed_known = 1'b1;
            fixed_value = first_time_i[port][31:0];
          end
          if (32'(fixed_off) == REG_IN_COUNT0 + port) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LO_LSB+:COUNT_W] = in_trig_i[port];
            fixed_value[COUNT_HI_LSB+:COUNT_W] = in_fault_i[port];
          end
          if (32'(fixed_off) == REG_OUT_COUNT0 + port) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LO_LSB+:COUNT_W] = out_fired_i[port];
            fixed_value[COUNT_HI_LSB+:COUNT_W] = out_merged_i[port];
          end
        end
        for (int unsigned pair = 0; pair < MergedWords; pair++) begin
          if (32'(fixed_off) == REG_IN_MERGED0 + pair) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LO_LSB+:COUNT_W] = in_merged_i[2*pair];
            if (2 * pair + 1 < PORTS) begin
              fixed_value[COUNT_HI_LSB+:COUNT_W] = in_merged_i[2*pair+1];
            end
          end
        end
        for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
          if (32'(fixed_off) == REG_OUT_COUNT_EXT0 + ext) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LO_LSB+:COUNT_W] = out_fired_i[XT_EXT_OUT_BASE+ext];
            fixed_value[COUNT_HI_LSB+:COUNT_W] = out_merged_i[XT_EXT_OUT_BASE+ext];
          end
        end
      end
    endcase
  end

  // Region decode and error causes.
  logic               cfg_copy_active;
  logic [CfgOffW-1:0] cfg_offset;
  logic [   PosW-1:0] hist_index;
  logic               wr_staged;

  cmn_reg_decode #(
      .ADDR_W     (AddrW),
      .HIST_DEPTH (LOG_DEPTH),
      .ENTRY_WORDS(XT_ENTRY_WORDS),
      .HIST_BASE  (XT_LOG_BASE)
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
      .hist_state_i     (log_state_i),
      .hist_valid_i     (log_valid_i),
      .low_page_o       (low_page),
      .fixed_off_o      (fixed_off),
      .cmd_commit_o     (cmd_commit_o),
      .cmd_cancel_o     (cmd_cancel_o),
      .cmd_clear_o      (cmd_clear_o),
      .cmd_rearm_o      (cmd_rearm_o),
      .cmd_sw_trig_o    (cmd_sw_trig),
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

  // Writes of the block's own registers, decoded from the low-page bits; a write with an
  // error cause acts on nothing.
  logic wr_good;
  logic wr_sticky;
  logic wr_sw_pulse;
  logic rd_first_lo;

  assign wr_good        = s1_write && (wr_cause == CMN_SERR_NONE);
  assign wr_sticky      = wr_good && low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY));
  assign wr_sw_pulse    = wr_good && low_page && (fixed_off == FixedOffW'(REG_SW_PULSE));
  assign sticky_clr_o   = wr_sticky ? s1_wdata[XT_NUM_CODES-1:0] : '0;

  assign stg_we_o       = s1_write && wr_staged;
  assign stg_cfg_o      = cfg_merge(staged_i, cfg_offset, s1_wdata);

  assign log_rd_req_o   = s1_read && rd_hist;
  assign log_rd_index_o = hist_index;

  // Software pulses act in the cycle after their write.
  logic [CHANNELS-1:0] sw_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_pulse_q <= '0;
    end else begin
      sw_pulse_q <= (wr_sw_pulse ? s1_wdata[CHANNELS-1:0] : '0) | {CHANNELS{cmd_sw_trig}};
    end
  end

  assign sw_pulse_o = sw_pulse_q;

  // A first-event time's low-word read latches its high word of that cycle.
  always_comb begin
    rd_first_lo = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (s1_read && low_page && (32'(fixed_off) == REG_FIRST_TIME_LO0 + port)) begin
        rd_first_lo = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_hi_q <= '0;
    end else if (rd_first_lo) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (32'(fixed_off) == REG_FIRST_TIME_LO0 + port) begin
          first_hi_q <= first_time_i[port][63:32];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Load register and high-word latches of the frame's 64-bit values
  // -----------------------------------------------------------------------------------------
  cmn_time_regs #(
      .FV_TIME_OFF(REG_FV_TIME)
  ) u_time_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s1_read_i        (s1_read),
      .s1_write_i       (wr_good),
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

  // One request per cycle: at most one command, staged write, W1C, pulse, load or log read.
  a_one_action :
  assert property ($onehot0(
      {
        cmd_commit_o,
        cmd_cancel_o,
        cmd_clear_o,
        cmd_rearm_o,
        cmd_sw_trig,
        stg_we_o,
        |sticky_clr_o,
        wr_sw_pulse,
        time_load_o,
        log_rd_req_o
      }
  ));
  a_bad_write_no_action :
  assert property (s1_write && wr_cause != CMN_SERR_NONE |-> !stg_we_o && sticky_clr_o == '0 &&
                   !time_load_o && !wr_sw_pulse);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
