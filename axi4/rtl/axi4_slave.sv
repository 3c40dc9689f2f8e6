// axi4_slave: register map of the AXI4 checker bank on the common register front end:
// identification, commands, status, sticky bits and counters of faults and capacity events,
// the first-violation record, the time base, the configuration regions and the history window.

module axi4_slave
  import cmn_pkg::*;
  import cmn_reg_pkg::*;
  import axi4_pkg::*;
  import axi4_reg_pkg::*;
#(
    parameter  int unsigned ID_W       = AX_ID_W,
    parameter  int unsigned ADDR_W     = AX_ADDR_W,
    parameter  int unsigned DATA_W     = AX_DATA_W,
    parameter  int unsigned USER_W     = AX_USER_W,
    parameter  int unsigned MAX_WR     = AX_MAX_WR,
    parameter  int unsigned MAX_RD     = AX_MAX_RD,
    parameter  int unsigned EARLY_W    = AX_EARLY_W,
    parameter  int unsigned HIST_DEPTH = AX_HIST_DEPTH,
    localparam int unsigned PosW       = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1,
    localparam int unsigned WrCntW     = $clog2(MAX_WR + 1),
    localparam int unsigned RdCntW     = $clog2(MAX_RD + 1),
    localparam int unsigned ECntW      = $clog2(EARLY_W + 1),
    parameter  type         slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type         slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                                               clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                                           slv_req_i,
    output logic                                               slv_gnt_o,
    output slv_rsp_t                                           slv_rsp_o,
    input  logic        [       CMN_TIME_W-1:0]                time_i,
    output logic                                               time_load_o,
    output logic        [       CMN_TIME_W-1:0]                time_load_value_o,
    output logic                                               cmd_commit_o,
    output logic                                               cmd_cancel_o,
    output logic                                               cmd_clear_o,
    output logic                                               cmd_rearm_o,
    output logic                                               cmd_sw_trig_o,
    output logic                                               cmd_sync_o,
    output logic        [    AX_NUM_FAULTS-1:0]                sticky_clr_o,
    output logic        [       AX_NUM_CAP-1:0]                cap_sticky_clr_o,
    output logic                                               stg_we_o,
    output axi4_cfg_t                                          stg_cfg_o,
    input  axi4_cfg_t                                          staged_i,
    input  axi4_cfg_t                                          active_i,
    input  cmn_commit_e                                        commit_state_i,
    input  logic        [      AX_REASON_W-1:0]                commit_reason_i,
    input  logic                                               reject_err_i,
    input  logic                                               commit_pending_i,
    input  logic        [        CMN_EVT_W-1:0]                land_count_i,
    input  logic        [    AX_NUM_FAULTS-1:0]                sticky_i,
    input  logic        [    AX_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count_i,
    input  logic        [       AX_NUM_CAP-1:0]                cap_sticky_i,
    input  logic        [       AX_NUM_CAP-1:0][CMN_EVT_W-1:0] cap_count_i,
    input  logic                                               fv_valid_i,
    input  axi4_viol_t                                         fv_i,
    input  logic        [       CMN_TIME_W-1:0]                fv_time_i,
    input  logic                                               fault_pin_i,
    input  logic                                               wr_lost_i,
    input  logic                                               rd_untracked_i,
    input  logic                                               rd_stuck_i,
    input  logic                                               aresetn_i,
    input  logic                                               unsync_i,
    input  logic        [        CMN_EVT_W-1:0]                unplaced_i,
    input  logic        [           WrCntW-1:0]                wr_tracked_i,
    input  logic        [           RdCntW-1:0]                rd_tracked_i,
    input  logic        [            ECntW-1:0]                early_i,
    input  cmn_hist_e                                          hist_state_i,
    input  logic        [               PosW:0]                hist_valid_i,
    input  logic        [             PosW-1:0]                hist_wptr_i,
    input  logic                                               hist_trig_placed_i,
    input  logic        [               PosW:0]                hist_trig_index_i,
    output logic                                               hist_rd_req_o,
    output logic        [             PosW-1:0]                hist_rd_index_o,
    input  logic        [AX_ENTRY_WORDS*32-1:0]                hist_rdata_i,
    input  logic                                               evt_fault_i,
    input  logic                                               evt_frozen_i,
    input  logic                                               evt_landed_i,
    input  logic                                               evt_rejected_i,
    input  logic                                               evt_capacity_i,
    output logic                                               irq_o
);

  // -------------------------------------------------------------------------------------------
  // Address map geometry
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AddrW = CMN_ADDR_W;
  localparam int unsigned DataW = CMN_DATA_W;
  localparam int unsigned EntryWords = AX_ENTRY_WORDS;
  localparam int unsigned WordW = $clog2(EntryWords);
  localparam int unsigned HistBase = axi4_hist_base(HIST_DEPTH);
  localparam int unsigned CfgOffW = $clog2(REG_CFG_REGION_WORDS);
  localparam int unsigned FixedOffW = REG_FIXED_PAGE_W;
  localparam int unsigned BusSize = $clog2(DATA_W / 8);
  localparam int unsigned StickyLoW = 32;
  localparam int unsigned StickyHiW = AX_NUM_FAULTS - StickyLoW;

  if (StickyHiW != CFG_FAULT_EN_HI_W) begin : gen_bad_split
    $fatal(1, "axi4_slave: the fault codes must split into 32 and 18 bits");
  end

  // -------------------------------------------------------------------------------------------
  // Front end
  // -------------------------------------------------------------------------------------------
  logic                         s1_read;
  logic                         s1_write;
  logic      [       AddrW-1:0] s1_addr;
  logic      [       DataW-1:0] s1_wdata;
  logic      [       DataW-1:0] fixed_value;
  logic      [       DataW-1:0] cfg_value;
  logic                         cfg_hit;
  cmn_serr_e                    rd_cause;
  cmn_serr_e                    wr_cause;
  cmn_serr_e                    wr_cause_frame;
  logic                         rd_hist;
  logic      [       WordW-1:0] hist_word;
  logic                         irq_enable_we;
  logic                         irq_pending_we;
  logic      [AXI4_NUM_IRQ-1:0] irq_event;
  logic      [AXI4_NUM_IRQ-1:0] irq_enable;
  logic      [AXI4_NUM_IRQ-1:0] irq_pending;
  logic                         serr_event;
  cmn_serr_e                    serr_cause;
  logic      [       AddrW-1:0] serr_addr;
  logic      [  CMN_TIME_W-1:0] serr_time;
  logic      [   CMN_EVT_W-1:0] serr_count;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FAULT] = evt_fault_i;
    irq_event[IRQ_HIST_FROZEN] = evt_frozen_i;
    irq_event[IRQ_COMMIT_LANDED] = evt_landed_i;
    irq_event[IRQ_COMMIT_REJECTED] = evt_rejected_i;
    irq_event[IRQ_CAPACITY] = evt_capacity_i;
  end

  cmn_reg_front #(
      .ADDR_W         (AddrW),
      .DATA_W         (DataW),
      .ID_W           (CMN_ID_W),
      .NUM_IRQ        (AXI4_NUM_IRQ),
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
      .ram_rdata_i     (hist_rdata_i),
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

  // -------------------------------------------------------------------------------------------
  // Configuration region layout (same for the staged and the active copy)
  // -------------------------------------------------------------------------------------------
  function automatic logic cfg_offset_mapped(logic [CfgOffW-1:0] offset);
    return 32'(offset) < CFG_WORDS;
  endfunction

  function automatic logic [DataW-1:0] cfg_read(axi4_cfg_t cfg, logic [CfgOffW-1:0] offset);
    logic [DataW-1:0] value;
    value = '0;
    case (offset)
      CfgOffW'(CFG_FAULT_EN_LO): value = cfg.fault_en[StickyLoW-1:0];
      CfgOffW'(CFG_FAULT_EN_HI): value[StickyHiW-1:0] = cfg.fault_en[AX_NUM_FAULTS-1:StickyLoW];
      CfgOffW'(CFG_CTRL): begin
        value[CFG_CTRL_TRIG_IN_EN_LSB] = cfg.trig_in_en;
        value[CFG_CTRL_FREEZE_COUNT_LSB+:CFG_CTRL_FREEZE_COUNT_W] = cfg.freeze_count;
      end
      CfgOffW'(CFG_READY_LIMIT): value[CFG_LIMIT_W-1:0] = cfg.ready_limit;
      CfgOffW'(CFG_WR_LIMIT): value[CFG_LIMIT_W-1:0] = cfg.wr_limit;
      CfgOffW'(CFG_RD_LIMIT): value[CFG_LIMIT_W-1:0] = cfg.rd_limit;
      default: value = '0;
    endcase
    return value;
  endfunction

  // The staged copy with the addressed field replaced; reserved bits of the word are ignored.
  function automatic axi4_cfg_t cfg_merge(axi4_cfg_t cfg, logic [CfgOffW-1:0] offset,
                                          logic [DataW-1:0] wdata);
    axi4_cfg_t merged;
    merged = cfg;
    case (offset)
      CfgOffW'(CFG_FAULT_EN_LO): merged.fault_en[StickyLoW-1:0] = wdata;
      CfgOffW'(CFG_FAULT_EN_HI): merged.fault_en[AX_NUM_FAULTS-1:StickyLoW] = wdata[StickyHiW-1:0];
      CfgOffW'(CFG_CTRL): begin
        merged.trig_in_en   = wdata[CFG_CTRL_TRIG_IN_EN_LSB];
        merged.freeze_count = wdata[CFG_CTRL_FREEZE_COUNT_LSB+:CFG_CTRL_FREEZE_COUNT_W];
      end
      CfgOffW'(CFG_READY_LIMIT): merged.ready_limit = wdata[CFG_LIMIT_W-1:0];
      CfgOffW'(CFG_WR_LIMIT): merged.wr_limit = wdata[CFG_LIMIT_W-1:0];
      CfgOffW'(CFG_RD_LIMIT): merged.rd_limit = wdata[CFG_LIMIT_W-1:0];
      default: merged = cfg;
    endcase
    return merged;
  endfunction

  // -------------------------------------------------------------------------------------------
  // S1 decode: fixed registers in the low page, decoded from the low address bits
  // -------------------------------------------------------------------------------------------
  logic                 low_page;
  logic [FixedOffW-1:0] fixed_off;
  logic                 fixed_known;
  logic                 fixed_wr_ok;
  logic [         31:0] ts_hi;
  logic [         31:0] fv_hi;
  logic [         31:0] serr_hi;
  logic [         31:0] load_lo;

  always_comb begin
    fixed_known = 1'b1;
    fixed_wr_ok = 1'b0;
    fixed_value = '0;
    case (fixed_off)
      FixedOffW'(REG_MAGIC): fixed_value = AXI4_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value = AXI4_VERSION;
      FixedOffW'(REG_PARAM_WIDTHS): begin
        fixed_value[PARAM_WIDTHS_ID_W_LSB+:PARAM_WIDTHS_ID_W_W] = PARAM_WIDTHS_ID_W_W'(ID_W);
        fixed_value[PARAM_WIDTHS_ADDR_W_LSB+:PARAM_WIDTHS_ADDR_W_W] =
            PARAM_WIDTHS_ADDR_W_W'(ADDR_W);
        fixed_value[PARAM_WIDTHS_USER_W_LSB+:PARAM_WIDTHS_USER_W_W] =
            PARAM_WIDTHS_USER_W_W'(USER_W);
        fixed_value[PARAM_WIDTHS_BUS_SIZE_LSB+:PARAM_WIDTHS_BUS_SIZE_W] =
            PARAM_WIDTHS_BUS_SIZE_W'(BusSize);
      end
      FixedOffW'(REG_PARAM_DATA_W):
      fixed_value[PARAM_DATA_W_VALUE_LSB+:PARAM_DATA_W_VALUE_W] = PARAM_DATA_W_VALUE_W'(DATA_W);
      FixedOffW'(REG_PARAM_COUNTS): begin
        fixed_value[PARAM_COUNTS_MAX_WR_LSB+:PARAM_COUNTS_MAX_WR_W] =
            PARAM_COUNTS_MAX_WR_W'(MAX_WR);
        fixed_value[PARAM_COUNTS_MAX_RD_LSB+:PARAM_COUNTS_MAX_RD_W] =
            PARAM_COUNTS_MAX_RD_W'(MAX_RD);
        fixed_value[PARAM_COUNTS_EARLY_W_LSB+:PARAM_COUNTS_EARLY_W_W] =
            PARAM_COUNTS_EARLY_W_W'(EARLY_W);
        fixed_value[PARAM_COUNTS_ENTRY_WORDS_LSB+:PARAM_COUNTS_ENTRY_WORDS_W] =
            PARAM_COUNTS_ENTRY_WORDS_W'(EntryWords);
      end
      FixedOffW'(REG_PARAM_DEPTH): fixed_value = HIST_DEPTH;
      FixedOffW'(REG_PARAM_HIST_BASE): fixed_value = HistBase;
      FixedOffW'(REG_PARAM_CODES): begin
        fixed_value[PARAM_CODES_FAULTS_LSB+:PARAM_CODES_FAULTS_W] =
            PARAM_CODES_FAULTS_W'(AX_NUM_FAULTS);
        fixed_value[PARAM_CODES_CNT_W_LSB+:PARAM_CODES_CNT_W_W] = PARAM_CODES_CNT_W_W'(CMN_EVT_W);
        fixed_value[PARAM_CODES_REASONS_LSB+:PARAM_CODES_REASONS_W] =
            PARAM_CODES_REASONS_W'(AX_NUM_REASONS);
        fixed_value[PARAM_CODES_CAP_LSB+:PARAM_CODES_CAP_W] = PARAM_CODES_CAP_W'(AX_NUM_CAP);
      end
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[AXI4_NUM_IRQ-1:0] = irq_enable;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[AXI4_NUM_IRQ-1:0] = irq_pending;
      end
      FixedOffW'(REG_STATUS): begin
        fixed_value[STATUS_HIST_STATE_LSB+:STATUS_HIST_STATE_W] = hist_state_i;
        fixed_value[STATUS_FAULT_LSB] = fault_pin_i;
        fixed_value[STATUS_FV_VALID_LSB] = fv_valid_i;
        fixed_value[STATUS_TRIG_PLACED_LSB] = hist_trig_placed_i;
        fixed_value[STATUS_WR_LOST_LSB] = wr_lost_i;
        fixed_value[STATUS_RD_UNTRACKED_LSB] = rd_untracked_i;
        fixed_value[STATUS_RD_STUCK_LSB] = rd_stuck_i;
        fixed_value[STATUS_ARESETN_LSB] = aresetn_i;
        fixed_value[STATUS_UNSYNC_LSB] = unsync_i;
      end
      FixedOffW'(REG_HIST_VALID): fixed_value = 32'(hist_valid_i);
      FixedOffW'(REG_HIST_WPTR): fixed_value = 32'(hist_wptr_i);
      FixedOffW'(REG_HIST_TRIG): begin
        fixed_value[HIST_TRIG_INDEX_LSB+:HIST_TRIG_INDEX_W] = HIST_TRIG_INDEX_W'(hist_trig_index_i);
        fixed_value[HIST_TRIG_PLACED_LSB] = hist_trig_placed_i;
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
      FixedOffW'(REG_COMMIT_COUNT): fixed_value[CMN_EVT_W-1:0] = land_count_i;
      FixedOffW'(REG_TRACK): begin
        fixed_value[TRACK_WRITES_LSB+:TRACK_WRITES_W] = TRACK_WRITES_W'(wr_tracked_i);
        fixed_value[TRACK_READS_LSB+:TRACK_READS_W]   = TRACK_READS_W'(rd_tracked_i);
        fixed_value[TRACK_EARLY_LSB+:TRACK_EARLY_W]   = TRACK_EARLY_W'(early_i);
      end
      FixedOffW'(REG_UNPLACED): fixed_value[UNPLACED_COUNT_LSB+:UNPLACED_COUNT_W] = unplaced_i;
      FixedOffW'(REG_FAULT_STICKY_LO): begin
        fixed_wr_ok = 1'b1;
        fixed_value = sticky_i[StickyLoW-1:0];
      end
      FixedOffW'(REG_FAULT_STICKY_HI): begin
        fixed_wr_ok = 1'b1;
        fixed_value[StickyHiW-1:0] = sticky_i[AX_NUM_FAULTS-1:StickyLoW];
      end
      FixedOffW'(REG_FV_INFO): begin
        fixed_value[FV_INFO_CODE_LSB+:FV_INFO_CODE_W] = fv_i.code;
        fixed_value[FV_INFO_CHANNEL_LSB+:FV_INFO_CHANNEL_W] = fv_i.channel;
        fixed_value[FV_INFO_VALID_LSB] = fv_valid_i;
      end
      FixedOffW'(REG_FV_ID): fixed_value[AX_MAX_ID_W-1:0] = fv_i.id;
      FixedOffW'(REG_FV_ADDR): fixed_value = fv_i.addr;
      FixedOffW'(REG_FV_BEAT): fixed_value[AX_LEN_W-1:0] = fv_i.beat;
      FixedOffW'(REG_FV_TIME): fixed_value = fv_time_i[31:0];
      FixedOffW'(REG_FV_TIME_HI): fixed_value = fv_hi;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[SERR_INFO_CAUSE_LSB+:SERR_INFO_CAUSE_W] = serr_cause;
        fixed_value[SERR_INFO_COUNT_LSB+:SERR_INFO_COUNT_W] = serr_count;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[AddrW-1:0] = serr_addr;
      FixedOffW'(REG_SERR_TIME): fixed_value = serr_time[31:0];
      FixedOffW'(REG_SERR_TIME_HI): fixed_value = serr_hi;
      FixedOffW'(REG_CAP_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[AX_NUM_CAP-1:0] = cap_sticky_i;
      end
      default: begin
        fixed_known = 1'b0;
        for (int event_idx = 0; event_idx < AX_NUM_CAP; event_idx++) begin
          if (fixed_off == FixedOffW'(REG_CAP_COUNT0 + event_idx)) begin
            fixed_known = 1'b1;
            fixed_value[CMN_EVT_W-1:0] = cap_count_i[event_idx];
          end
        end
        for (int code = 0; code < AX_NUM_FAULTS; code++) begin
          if (fixed_off == FixedOffW'(REG_FAULT_COUNT0 + code)) begin
            fixed_known = 1'b1;
            fixed_value[CMN_EVT_W-1:0] = count_i[code];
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
      .HIST_DEPTH (HIST_DEPTH),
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
      .hist_state_i     (hist_state_i),
      .hist_valid_i     (hist_valid_i),
      .low_page_o       (low_page),
      .fixed_off_o      (fixed_off),
      .cmd_commit_o     (cmd_commit_o),
      .cmd_cancel_o     (cmd_cancel_o),
      .cmd_clear_o      (cmd_clear_o),
      .cmd_rearm_o      (cmd_rearm_o),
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
      .wr_cause_o       (wr_cause_frame),
      .wr_staged_o      (wr_staged)
  );

  assign cfg_value = cfg_read(cfg_copy_active ? active_i : staged_i, cfg_offset);

  // SYNC is this block's command code: the frame's decode takes it for a bad code, so the
  // block performs it and logs no error in its place.
  logic sync_write;

  assign sync_write = low_page && (fixed_off == FixedOffW'(REG_COMMAND)) &&
      (s1_wdata[COMMAND_CODE_LSB+:COMMAND_CODE_W] == CMD_SYNC);
  assign wr_cause = sync_write ? CMN_SERR_NONE : wr_cause_frame;
  assign cmd_sync_o = s1_write && sync_write;

  // Writes of this map's own registers; the write's error cause comes from the decode.
  logic wr_sticky_lo;
  logic wr_sticky_hi;
  logic wr_cap_sticky;

  assign wr_sticky_lo  = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY_LO));
  assign wr_sticky_hi  = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY_HI));
  assign wr_cap_sticky = low_page && (fixed_off == FixedOffW'(REG_CAP_STICKY));

  always_comb begin
    sticky_clr_o = '0;
    if (s1_write && wr_sticky_lo) begin
      sticky_clr_o[StickyLoW-1:0] = s1_wdata;
    end
    if (s1_write && wr_sticky_hi) begin
      sticky_clr_o[AX_NUM_FAULTS-1:StickyLoW] = s1_wdata[StickyHiW-1:0];
    end
  end

  assign cap_sticky_clr_o = (s1_write && wr_cap_sticky) ? s1_wdata[AX_NUM_CAP-1:0] : '0;

  assign stg_we_o         = s1_write && wr_staged;
  assign stg_cfg_o        = cfg_merge(staged_i, cfg_offset, s1_wdata);

  assign hist_rd_req_o    = s1_read && rd_hist;
  assign hist_rd_index_o  = hist_index;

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
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // One request per cycle: at most one command, staged write, W1C, load or history read.
  a_one_action :
  assert property ($onehot0(
      {
        cmd_commit_o,
        cmd_cancel_o,
        cmd_clear_o,
        cmd_rearm_o,
        cmd_sw_trig_o,
        cmd_sync_o,
        stg_we_o,
        |sticky_clr_o,
        |cap_sticky_clr_o,
        time_load_o,
        hist_rd_req_o
      }
  ));
  // A dropped write acts on nothing; an error is logged by the front end.
  a_bad_write_no_action :
  assert property (s1_write && wr_cause != CMN_SERR_NONE |-> !stg_we_o &&
                   sticky_clr_o == '0 && cap_sticky_clr_o == '0 && !time_load_o);
  // A SYNC write is the only command write the frame's decode rejects and the block takes.
  a_sync_is_bad_frame_code :
  assert property (cmd_sync_o |-> wr_cause_frame == CMN_SERR_WR_BAD_COMMAND &&
                   wr_cause == CMN_SERR_NONE);
  a_error_event :
  assert property (serr_event == ((s1_read && rd_cause != CMN_SERR_NONE) ||
                                  (s1_write && wr_cause != CMN_SERR_NONE)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
