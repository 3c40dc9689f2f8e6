// sp_slave: register file and trace readout on a request/grant slave port.
// Four-stage read pipeline (S0 request flops, S1 decode, S2 RAM, S3 word select), posted
// writes acting in S1, the slave error log, the interrupt controller and the time-base load and
// high-word latches. Every register field sits at its named position of the package.

module sp_slave
  import survey_probe_pkg::*;
#(
    parameter int unsigned ADDR_W = SP_ADDR_W,
    parameter int unsigned DATA_W = SP_DATA_W,
    parameter int unsigned ID_W = SP_ID_W,
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK = SP_WR_TRACK,
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT,
    parameter int unsigned CNT_W = SP_CNT_W,
    parameter bit AUTO_ARM = SP_AUTO_ARM,
    parameter type slv_req_t = survey_probe_pkg::slv_req_t,
    parameter type slv_rsp_t = survey_probe_pkg::slv_rsp_t
) (
    input  logic                               clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                           slv_req_i,
    output logic                               slv_gnt_o,
    output slv_rsp_t                           slv_rsp_o,
    output logic                               cmd_arm_o,
    output logic                               cmd_disarm_o,
    output logic                               cmd_commit_o,
    output logic                               cmd_cancel_o,
    output logic                               cmd_sw_trig_o,
    output logic                               cmd_clear_o,
    output logic           [SP_NUM_FAULTS-1:0] sticky_clr_o,
    output logic                               stg_we_o,
    output cfg_t                               stg_cfg_o,
    input  cfg_t                               staged_i,
    input  cfg_t                               active_i,
    input  commit_status_t                     commit_i,
    input  bank_status_t                       bank_i,
    input  seq_status_t                        seq_i,
    input  buf_status_t                        buf_i,
    output logic                               rd_req_o,
    output logic           [     SP_POS_W-1:0] rd_index_o,
    input  rec_t                               rd_data_i,
    input  logic                               evt_fault_i,
    input  logic                               evt_fire_i,
    input  logic                               evt_done_i,
    input  logic                               evt_landed_i,
    input  logic                               evt_rejected_i,
    input  logic           [    SP_TIME_W-1:0] time_i,
    output logic                               time_load_o,
    output logic           [    SP_TIME_W-1:0] time_value_o,
    output logic                               irq_o
);

  // -----------------------------------------------------------------------------------------
  // Address map geometry
  // -----------------------------------------------------------------------------------------
  localparam int unsigned RecordWords = SP_RECORD_WORDS;
  localparam int unsigned WordIdxW = (RecordWords > 1) ? $clog2(RecordWords) : 1;
  localparam int unsigned RecIdxW = $clog2(TRACE_DEPTH);
  localparam int unsigned WindowWords = TRACE_DEPTH * RecordWords;
  localparam int unsigned WindowW = $clog2(WindowWords);
  localparam int unsigned TraceBase = sp_trace_base(TRACE_DEPTH);
  // The window is aligned to its own size, so its decode is one compare of the upper bits.
  localparam logic [ADDR_W-1:0] TraceBaseUpper = ADDR_W'(TraceBase >> WindowW);
  localparam int unsigned CfgOffW = $clog2(REG_CFG_REGION_WORDS);
  localparam logic [ADDR_W-1:0] CfgStagedUpper = ADDR_W'(REG_CFG_STAGED_BASE >> CfgOffW);
  localparam logic [ADDR_W-1:0] CfgActiveUpper = ADDR_W'(REG_CFG_ACTIVE_BASE >> CfgOffW);
  localparam int unsigned CfgCopyBit = $clog2(REG_CFG_ACTIVE_BASE);

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if (ADDR_W != SP_ADDR_W || DATA_W != SP_DATA_W || ID_W != SP_ID_W) begin : gen_bad_widths
    $fatal(1, "sp_slave: ADDR_W, DATA_W and ID_W must equal the package values");
  end
  if (TRIG_STAGES != SP_TRIG_STAGES || CNT_W != SP_CNT_W) begin : gen_bad_stages
    $fatal(1, "sp_slave: TRIG_STAGES and CNT_W must equal the package values");
  end
  if ($bits(slv_req_i.addr) != ADDR_W) begin : gen_bad_req_addr
    $fatal(1, "sp_slave: slv_req_t addr width does not match ADDR_W");
  end
  if ($bits(slv_req_i.wdata) != DATA_W || $bits(slv_req_i.id) != ID_W) begin : gen_bad_req_t
    $fatal(1, "sp_slave: slv_req_t wdata or id width does not match DATA_W, ID_W");
  end
  if ($bits(slv_rsp_o.rdata) != DATA_W || $bits(slv_rsp_o.id) != ID_W) begin : gen_bad_rsp_t
    $fatal(1, "sp_slave: slv_rsp_t field widths do not match DATA_W, ID_W");
  end
  // A 64-bit value reads as a low and a high register word.
  if (SP_TIME_W != TIMESTAMP_VALUE_W + TIMESTAMP_HI_VALUE_W) begin : gen_bad_time_split
    $fatal(1, "sp_slave: the time base must split into REG_TIMESTAMP and REG_TIMESTAMP_HI");
  end
  if (DATA_W < SP_REG_W || ID_W > FF_ID_REQ_ID_W || ADDR_W > 32) begin : gen_bad_reg_fit
    $fatal(1, "sp_slave: registers need DATA_W >= 32, ID_W <= 8 and ADDR_W <= 32");
  end
  if ((TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0 || TRACE_DEPTH < 16) begin : gen_bad_depth
    $fatal(1, "sp_slave: TRACE_DEPTH must be a power of two of at least 16");
  end
  if (((REG_CFG_ACTIVE_BASE >> CfgCopyBit) & 1) != 1 || ((REG_CFG_STAGED_BASE >> CfgCopyBit) & 1) != 0)
  begin : gen_bad_cfg_map
    $fatal(1, "sp_slave: the active configuration region must be told apart by one address bit");
  end
  if ((64'(TraceBase) * 64'd2) > (64'd1 << ADDR_W)) begin : gen_bad_window
    $fatal(1, "sp_slave: the trace window does not fit the slave address space");
  end

  // -----------------------------------------------------------------------------------------
  // Configuration register layout (same for the staged and the active region)
  // -----------------------------------------------------------------------------------------
  localparam int unsigned StgOffW = $clog2(CFG_STAGE_STRIDE);  // offset inside a block
  localparam int unsigned StgWordW = 3;  // a stage block uses its first 8 words

  function automatic logic cfg_is_global(logic [CfgOffW-1:0] offset);
    return 32'(offset) < CFG_STAGE_BASE;
  endfunction

  function automatic logic cfg_is_stage(logic [CfgOffW-1:0] offset, int unsigned stage_idx);
    return (32'(offset) >> StgOffW) == ((CFG_STAGE_BASE + stage_idx * CFG_STAGE_STRIDE) >> StgOffW);
  endfunction

  function automatic logic cfg_offset_mapped(logic [CfgOffW-1:0] offset);
    logic hit;
    hit = (offset == CfgOffW'(CFG_CTRL)) || (offset == CfgOffW'(CFG_PRE_COUNT)) ||
          (offset == CfgOffW'(CFG_GNT_LIMIT)) || (offset == CfgOffW'(CFG_WIN_LO)) ||
          (offset == CfgOffW'(CFG_WIN_HI));
    for (int unsigned stage_idx = 0; stage_idx < TRIG_STAGES; stage_idx++) begin
      if (cfg_is_stage(offset, stage_idx) && offset[StgOffW-1:StgWordW] == '0) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic [DATA_W-1:0] cfg_read(cfg_t cfg, logic [CfgOffW-1:0] offset);
    logic       [StgWordW-1:0] word;
    stage_cfg_t                stage_cfg;
    logic       [  DATA_W-1:0] value;
    word = offset[StgWordW-1:0];
    stage_cfg = cfg.stage[0];
    for (int unsigned stage_idx = 1; stage_idx < SP_TRIG_STAGES; stage_idx++) begin
      if (cfg_is_stage(offset, stage_idx)) begin
        stage_cfg = cfg.stage[stage_idx];
      end
    end
    value = '0;
    if (cfg_is_global(offset)) begin
      case (offset)
        CfgOffW'(CFG_CTRL): begin
          value[CFG_CTRL_CAPTURE_MODE_LSB+:CFG_CTRL_CAPTURE_MODE_W] = cfg.capture_mode;
          value[CFG_CTRL_RAW_WIN_ONLY_LSB+:CFG_CTRL_RAW_WIN_ONLY_W] = cfg.raw_win_only;
          value[CFG_CTRL_FAULT_EN_LSB+:CFG_CTRL_FAULT_EN_W] = cfg.fault_en;
          value[CFG_CTRL_STAGE_COUNT_LSB+:CFG_CTRL_STAGE_COUNT_W] = cfg.stage_count;
        end
        CfgOffW'(CFG_PRE_COUNT):
        value[CFG_PRE_COUNT_VALUE_LSB+:CFG_PRE_COUNT_VALUE_W] = cfg.pre_count;
        CfgOffW'(CFG_GNT_LIMIT):
        value[CFG_GNT_LIMIT_VALUE_LSB+:CFG_GNT_LIMIT_VALUE_W] = cfg.gnt_limit;
        CfgOffW'(CFG_WIN_LO): value[CFG_WIN_LO_VALUE_LSB+:CFG_WIN_LO_VALUE_W] = cfg.win_lo;
        CfgOffW'(CFG_WIN_HI): value[CFG_WIN_HI_VALUE_LSB+:CFG_WIN_HI_VALUE_W] = cfg.win_hi;
        default: value = '0;
      endcase
    end else begin
      case (word)
        StgWordW'(STG_CTRL): begin
          value[STG_CTRL_CTRL_MASK_LSB+:STG_CTRL_CTRL_MASK_W] = stage_cfg.ctrl_mask;
          value[STG_CTRL_CTRL_VALUE_LSB+:STG_CTRL_CTRL_VALUE_W] = stage_cfg.ctrl_value;
          value[STG_CTRL_FAULT_MASK_LSB+:STG_CTRL_FAULT_MASK_W] = stage_cfg.fault_mask;
          value[STG_CTRL_RSP_SEL_LSB+:STG_CTRL_RSP_SEL_W] = stage_cfg.rsp_sel;
          value[STG_CTRL_INVERT_LSB+:STG_CTRL_INVERT_W] = stage_cfg.invert;
          value[STG_CTRL_CONSECUTIVE_LSB+:STG_CTRL_CONSECUTIVE_W] = stage_cfg.consecutive;
        end
        StgWordW'(STG_REPEAT):
        value[STG_REPEAT_VALUE_LSB+:STG_REPEAT_VALUE_W] = stage_cfg.repeat_count;
        StgWordW'(STG_TIMEOUT):
        value[STG_TIMEOUT_VALUE_LSB+:STG_TIMEOUT_VALUE_W] = stage_cfg.timeout;
        StgWordW'(STG_ADDR_MASK):
        value[STG_ADDR_MASK_VALUE_LSB+:STG_ADDR_MASK_VALUE_W] = stage_cfg.addr_mask;
        StgWordW'(STG_ADDR_VALUE):
        value[STG_ADDR_VALUE_VALUE_LSB+:STG_ADDR_VALUE_VALUE_W] = stage_cfg.addr_value;
        StgWordW'(STG_DATA_MASK):
        value[STG_DATA_MASK_VALUE_LSB+:STG_DATA_MASK_VALUE_W] = stage_cfg.data_mask;
        StgWordW'(STG_DATA_VALUE):
        value[STG_DATA_VALUE_VALUE_LSB+:STG_DATA_VALUE_VALUE_W] = stage_cfg.data_value;
        StgWordW'(STG_ID): begin
          value[STG_ID_ID_MASK_LSB+:STG_ID_ID_MASK_W]   = stage_cfg.id_mask;
          value[STG_ID_ID_VALUE_LSB+:STG_ID_ID_VALUE_W] = stage_cfg.id_value;
        end
        default: value = '0;
      endcase
    end
    return value;
  endfunction

  // The staged copy with the addressed field replaced; reserved bits of the word are ignored.
  function automatic cfg_t cfg_merge(cfg_t cfg, logic [CfgOffW-1:0] offset,
                                     logic [DATA_W-1:0] wdata);
    logic [StgWordW-1:0] word;
    cfg_t                merged;
    word   = offset[StgWordW-1:0];
    merged = cfg;
    if (cfg_is_global(offset)) begin
      case (offset)
        CfgOffW'(CFG_CTRL): begin
          merged.capture_mode =
              capture_mode_e'(wdata[CFG_CTRL_CAPTURE_MODE_LSB+:CFG_CTRL_CAPTURE_MODE_W]);
          merged.raw_win_only = wdata[CFG_CTRL_RAW_WIN_ONLY_LSB+:CFG_CTRL_RAW_WIN_ONLY_W];
          merged.fault_en = wdata[CFG_CTRL_FAULT_EN_LSB+:CFG_CTRL_FAULT_EN_W];
          merged.stage_count = wdata[CFG_CTRL_STAGE_COUNT_LSB+:CFG_CTRL_STAGE_COUNT_W];
        end
        CfgOffW'(CFG_PRE_COUNT):
        merged.pre_count = wdata[CFG_PRE_COUNT_VALUE_LSB+:CFG_PRE_COUNT_VALUE_W];
        CfgOffW'(CFG_GNT_LIMIT):
        merged.gnt_limit = wdata[CFG_GNT_LIMIT_VALUE_LSB+:CFG_GNT_LIMIT_VALUE_W];
        CfgOffW'(CFG_WIN_LO): merged.win_lo = wdata[CFG_WIN_LO_VALUE_LSB+:CFG_WIN_LO_VALUE_W];
        CfgOffW'(CFG_WIN_HI): merged.win_hi = wdata[CFG_WIN_HI_VALUE_LSB+:CFG_WIN_HI_VALUE_W];
        default: merged = cfg;
      endcase
    end else begin
      for (int unsigned stage_idx = 0; stage_idx < SP_TRIG_STAGES; stage_idx++) begin
        if (cfg_is_stage(offset, stage_idx)) begin
          case (word)
            StgWordW'(STG_CTRL): begin
              merged.stage[stage_idx].ctrl_mask =
                  wdata[STG_CTRL_CTRL_MASK_LSB+:STG_CTRL_CTRL_MASK_W];
              merged.stage[stage_idx].ctrl_value =
                  wdata[STG_CTRL_CTRL_VALUE_LSB+:STG_CTRL_CTRL_VALUE_W];
              merged.stage[stage_idx].fault_mask =
                  wdata[STG_CTRL_FAULT_MASK_LSB+:STG_CTRL_FAULT_MASK_W];
              merged.stage[stage_idx].rsp_sel = wdata[STG_CTRL_RSP_SEL_LSB+:STG_CTRL_RSP_SEL_W];
              merged.stage[stage_idx].invert = wdata[STG_CTRL_INVERT_LSB+:STG_CTRL_INVERT_W];
              merged.stage[stage_idx].consecutive =
                  wdata[STG_CTRL_CONSECUTIVE_LSB+:STG_CTRL_CONSECUTIVE_W];
            end
            StgWordW'(STG_REPEAT):
            merged.stage[stage_idx].repeat_count = wdata[STG_REPEAT_VALUE_LSB+:STG_REPEAT_VALUE_W];
            StgWordW'(STG_TIMEOUT):
            merged.stage[stage_idx].timeout = wdata[STG_TIMEOUT_VALUE_LSB+:STG_TIMEOUT_VALUE_W];
            StgWordW'(STG_ADDR_MASK):
            merged.stage[stage_idx].addr_mask =
                wdata[STG_ADDR_MASK_VALUE_LSB+:STG_ADDR_MASK_VALUE_W];
            StgWordW'(STG_ADDR_VALUE):
            merged.stage[stage_idx].addr_value =
                wdata[STG_ADDR_VALUE_VALUE_LSB+:STG_ADDR_VALUE_VALUE_W];
            StgWordW'(STG_DATA_MASK):
            merged.stage[stage_idx].data_mask =
                wdata[STG_DATA_MASK_VALUE_LSB+:STG_DATA_MASK_VALUE_W];
            StgWordW'(STG_DATA_VALUE):
            merged.stage[stage_idx].data_value =
                wdata[STG_DATA_VALUE_VALUE_LSB+:STG_DATA_VALUE_VALUE_W];
            StgWordW'(STG_ID): begin
              merged.stage[stage_idx].id_mask  = wdata[STG_ID_ID_MASK_LSB+:STG_ID_ID_MASK_W];
              merged.stage[stage_idx].id_value = wdata[STG_ID_ID_VALUE_LSB+:STG_ID_ID_VALUE_W];
            end
            default: merged = cfg;
          endcase
        end
      end
    end
    return merged;
  endfunction

  // -----------------------------------------------------------------------------------------
  // S0: grant and request flops
  // -----------------------------------------------------------------------------------------
  logic              gnt_q;
  logic              s1_valid_q;
  logic              s1_we_q;
  logic [ADDR_W-1:0] s1_addr_q;
  logic [DATA_W-1:0] s1_wdata_q;
  logic [  ID_W-1:0] s1_id_q;

  // Never back-pressures: the grant only masks the cycles of reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      gnt_q <= 1'b1;
      s1_valid_q <= slv_req_i.req & gnt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_we_q <= slv_req_i.we;
    s1_addr_q <= slv_req_i.addr;
    s1_wdata_q <= slv_req_i.wdata;
    s1_id_q <= slv_req_i.id;
  end

  assign slv_gnt_o = gnt_q;

  // -----------------------------------------------------------------------------------------
  // S1: decode
  // -----------------------------------------------------------------------------------------
  logic                        s1_read;
  logic                        s1_write;
  logic       [SP_NUM_IRQ-1:0] irq_enable_q;
  logic       [SP_NUM_IRQ-1:0] irq_pending_q;
  slave_err_e                  serr_cause_q;
  logic       [    ADDR_W-1:0] serr_addr_q;
  logic       [  SP_EVT_W-1:0] serr_count_q;
  logic       [ SP_TIME_W-1:0] serr_ts_q;

  // Low word of the next time-base load, and the high-word latch of each 64-bit value: a read of
  // the low word copies the high word of that same cycle, so a low then a high read is one value.
  localparam int unsigned HiW = TIMESTAMP_HI_VALUE_W;
  localparam int unsigned HiLsb = TIMESTAMP_VALUE_W;  // the high word starts above the low one
  logic [TIME_LOAD_LO_VALUE_W-1:0] time_load_lo_q;
  logic [                 HiW-1:0] ts_hi_q;
  logic [                 HiW-1:0] trig_ts_hi_q;
  logic [                 HiW-1:0] ff_ts_hi_q;
  logic [                 HiW-1:0] serr_ts_hi_q;

  assign s1_read  = s1_valid_q & ~s1_we_q;
  assign s1_write = s1_valid_q & s1_we_q;

  // Fixed registers: identification, commands, status, fault and error log, all in the low
  // page 0x000-0x07F. The page is one compare of the upper address bits; the register is
  // decoded from the low bits only.
  localparam int unsigned FixedOffW = 7;
  localparam logic [COMMAND_VALUE_W-1:0] CmdLast = CMD_CLEAR;

  logic                 low_page;
  logic [FixedOffW-1:0] fixed_off;
  logic                 fixed_known;
  logic                 fixed_hit;
  logic                 fixed_wr_ok;
  logic [   DATA_W-1:0] fixed_value;

  assign low_page  = (s1_addr_q >> FixedOffW) == '0;
  assign fixed_off = s1_addr_q[FixedOffW-1:0];
  assign fixed_hit = low_page && fixed_known;

  always_comb begin
    fixed_known = 1'b1;
    fixed_wr_ok = 1'b0;
    fixed_value = '0;
    case (fixed_off)
      FixedOffW'(REG_MAGIC): fixed_value[MAGIC_VALUE_LSB+:MAGIC_VALUE_W] = SP_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value[VERSION_VALUE_LSB+:VERSION_VALUE_W] = SP_VERSION;
      FixedOffW'(REG_PARAM_WIDTHS): begin
        fixed_value[PARAM_WIDTHS_ADDR_W_LSB+:PARAM_WIDTHS_ADDR_W_W] =
            PARAM_WIDTHS_ADDR_W_W'(ADDR_W);
        fixed_value[PARAM_WIDTHS_DATA_W_LSB+:PARAM_WIDTHS_DATA_W_W] =
            PARAM_WIDTHS_DATA_W_W'(DATA_W);
        fixed_value[PARAM_WIDTHS_ID_W_LSB+:PARAM_WIDTHS_ID_W_W] = PARAM_WIDTHS_ID_W_W'(ID_W);
        fixed_value[PARAM_WIDTHS_CNT_W_LSB+:PARAM_WIDTHS_CNT_W_W] = PARAM_WIDTHS_CNT_W_W'(CNT_W);
      end
      FixedOffW'(REG_PARAM_COUNTS): begin
        fixed_value[PARAM_COUNTS_OUTSTANDING_LSB+:PARAM_COUNTS_OUTSTANDING_W] =
            PARAM_COUNTS_OUTSTANDING_W'(OUTSTANDING);
        fixed_value[PARAM_COUNTS_WR_TRACK_LSB+:PARAM_COUNTS_WR_TRACK_W] =
            PARAM_COUNTS_WR_TRACK_W'(WR_TRACK);
        fixed_value[PARAM_COUNTS_TRIG_STAGES_LSB+:PARAM_COUNTS_TRIG_STAGES_W] =
            PARAM_COUNTS_TRIG_STAGES_W'(TRIG_STAGES);
        fixed_value[PARAM_COUNTS_RECORD_WORDS_LSB+:PARAM_COUNTS_RECORD_WORDS_W] =
            PARAM_COUNTS_RECORD_WORDS_W'(RecordWords);
      end
      FixedOffW'(REG_PARAM_DEPTH):
      fixed_value[PARAM_DEPTH_VALUE_LSB+:PARAM_DEPTH_VALUE_W] = TRACE_DEPTH;
      FixedOffW'(REG_PARAM_GNT): begin
        fixed_value[PARAM_GNT_MAX_GNT_LAT_LSB+:PARAM_GNT_MAX_GNT_LAT_W] =
            PARAM_GNT_MAX_GNT_LAT_W'(MAX_GNT_LAT);
        fixed_value[PARAM_GNT_AUTO_ARM_LSB+:PARAM_GNT_AUTO_ARM_W] = AUTO_ARM;
        fixed_value[PARAM_GNT_TS_W_LSB+:PARAM_GNT_TS_W_W] = PARAM_GNT_TS_W_W'(SP_TS_W);
      end
      FixedOffW'(REG_PARAM_TRACE_BASE):
      fixed_value[PARAM_TRACE_BASE_VALUE_LSB+:PARAM_TRACE_BASE_VALUE_W] = TraceBase;
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_ENABLE_VALUE_LSB+:IRQ_ENABLE_VALUE_W] = irq_enable_q;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_PENDING_VALUE_LSB+:IRQ_PENDING_VALUE_W] = irq_pending_q;
      end
      FixedOffW'(REG_CAPTURE): begin
        fixed_value[CAPTURE_STATE_LSB+:CAPTURE_STATE_W] = buf_i.state;
        fixed_value[CAPTURE_STAGE_LSB+:CAPTURE_STAGE_W] = CAPTURE_STAGE_W'(seq_i.stage);
        fixed_value[CAPTURE_TRIGGERED_LSB+:CAPTURE_TRIGGERED_W] = buf_i.triggered;
      end
      FixedOffW'(REG_TRACE_VALID):
      fixed_value[TRACE_VALID_VALUE_LSB+:TRACE_VALID_VALUE_W] = buf_i.valid_count;
      FixedOffW'(REG_TRACE_OLDEST):
      fixed_value[TRACE_OLDEST_VALUE_LSB+:TRACE_OLDEST_VALUE_W] = buf_i.oldest;
      FixedOffW'(REG_TRACE_TRIG): begin
        fixed_value[TRACE_TRIG_INDEX_LSB+:TRACE_TRIG_INDEX_W]   = buf_i.trig_index;
        fixed_value[TRACE_TRIG_PLACED_LSB+:TRACE_TRIG_PLACED_W] = buf_i.triggered;
      end
      FixedOffW'(REG_TRACE_WPTR):
      fixed_value[TRACE_WPTR_VALUE_LSB+:TRACE_WPTR_VALUE_W] = buf_i.wptr;
      FixedOffW'(REG_TIMESTAMP):
      fixed_value[TIMESTAMP_VALUE_LSB+:TIMESTAMP_VALUE_W] = time_i[TIMESTAMP_VALUE_W-1:0];
      FixedOffW'(REG_TRIG_COUNT):
      fixed_value[TRIG_COUNT_VALUE_LSB+:TRIG_COUNT_VALUE_W] = seq_i.trig_count;
      FixedOffW'(REG_TRIG_TS):
      fixed_value[TRIG_TS_VALUE_LSB+:TRIG_TS_VALUE_W] = seq_i.trig_ts[TRIG_TS_VALUE_W-1:0];
      FixedOffW'(REG_COMMIT_STATUS): begin
        fixed_value[COMMIT_STATUS_STATE_LSB+:COMMIT_STATUS_STATE_W] = commit_i.state;
        fixed_value[COMMIT_STATUS_REASON_LSB+:COMMIT_STATUS_REASON_W] = commit_i.reason;
        fixed_value[COMMIT_STATUS_REJECT_ERR_LSB+:COMMIT_STATUS_REJECT_ERR_W] = commit_i.reject_err;
      end
      FixedOffW'(REG_COMMIT_COUNT):
      fixed_value[COMMIT_COUNT_VALUE_LSB+:COMMIT_COUNT_VALUE_W] = commit_i.land_count;
      FixedOffW'(REG_TIMESTAMP_HI):
      fixed_value[TIMESTAMP_HI_VALUE_LSB+:TIMESTAMP_HI_VALUE_W] = ts_hi_q;
      FixedOffW'(REG_TIME_LOAD_LO): begin
        fixed_wr_ok = 1'b1;
        fixed_value[TIME_LOAD_LO_VALUE_LSB+:TIME_LOAD_LO_VALUE_W] = time_load_lo_q;
      end
      // Write-only: reads return 0 without an error.
      FixedOffW'(REG_TIME_LOAD_HI): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_TRIG_TS_HI):
      fixed_value[TRIG_TS_HI_VALUE_LSB+:TRIG_TS_HI_VALUE_W] = trig_ts_hi_q;
      FixedOffW'(REG_FAULT_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[FAULT_STICKY_VALUE_LSB+:FAULT_STICKY_VALUE_W] = bank_i.sticky;
      end
      FixedOffW'(REG_FF_INFO): begin
        fixed_value[FF_INFO_FAULT_LSB+:FF_INFO_FAULT_W] = bank_i.first.fault;
        fixed_value[FF_INFO_VALID_LSB+:FF_INFO_VALID_W] = bank_i.first.valid;
      end
      FixedOffW'(REG_FF_TS):
      fixed_value[FF_TS_VALUE_LSB+:FF_TS_VALUE_W] = bank_i.first.ts[FF_TS_VALUE_W-1:0];
      FixedOffW'(REG_FF_ID): begin
        fixed_value[FF_ID_REQ_ID_LSB+:FF_ID_REQ_ID_W] = FF_ID_REQ_ID_W'(bank_i.first.req_id);
        fixed_value[FF_ID_RSP_ID_LSB+:FF_ID_RSP_ID_W] = FF_ID_RSP_ID_W'(bank_i.first.rsp_id);
      end
      FixedOffW'(REG_FF_ADDR): fixed_value[FF_ADDR_VALUE_LSB+:FF_ADDR_VALUE_W] = bank_i.first.addr;
      FixedOffW'(REG_FF_TS_HI): fixed_value[FF_TS_HI_VALUE_LSB+:FF_TS_HI_VALUE_W] = ff_ts_hi_q;
      FixedOffW'(REG_FF_RSP_INFO): begin
        fixed_value[FF_RSP_INFO_VALID_LSB+:FF_RSP_INFO_VALID_W] = bank_i.first.rsp_valid;
        fixed_value[FF_RSP_INFO_HIT_LSB+:FF_RSP_INFO_HIT_W] = bank_i.first.rsp_hit;
        fixed_value[FF_RSP_INFO_EXP_LSB+:FF_RSP_INFO_EXP_W] = bank_i.first.rsp_exp;
        fixed_value[FF_RSP_INFO_AGE_LSB+:FF_RSP_INFO_AGE_W] = bank_i.first.age;
      end
      FixedOffW'(REG_FF_RD_ADDR):
      fixed_value[FF_RD_ADDR_VALUE_LSB+:FF_RD_ADDR_VALUE_W] = bank_i.first.rd_addr;
      FixedOffW'(REG_FF_RDATA):
      fixed_value[FF_RDATA_VALUE_LSB+:FF_RDATA_VALUE_W] = bank_i.first.rdata;
      FixedOffW'(REG_FF_EXP_DATA):
      fixed_value[FF_EXP_DATA_VALUE_LSB+:FF_EXP_DATA_VALUE_W] = bank_i.first.exp_data;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[SERR_INFO_CAUSE_LSB+:SERR_INFO_CAUSE_W] = serr_cause_q;
        fixed_value[SERR_INFO_COUNT_LSB+:SERR_INFO_COUNT_W] = serr_count_q;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[SERR_ADDR_VALUE_LSB+:SERR_ADDR_VALUE_W] = serr_addr_q;
      FixedOffW'(REG_SERR_TS):
      fixed_value[SERR_TS_VALUE_LSB+:SERR_TS_VALUE_W] = serr_ts_q[SERR_TS_VALUE_W-1:0];
      FixedOffW'(REG_SERR_TS_HI):
      fixed_value[SERR_TS_HI_VALUE_LSB+:SERR_TS_HI_VALUE_W] = serr_ts_hi_q;
      default: begin
        fixed_known = 1'b0;
        for (int fault_idx = 0; fault_idx < SP_NUM_FAULTS; fault_idx++) begin
          if (fixed_off == FixedOffW'(REG_FAULT_COUNT0 + fault_idx)) begin
            fixed_known = 1'b1;
            fixed_value[FAULT_COUNT_VALUE_LSB+:FAULT_COUNT_VALUE_W] = bank_i.count[fault_idx];
          end
        end
      end
    endcase
  end

  // Configuration regions and the trace window.
  logic                cfg_staged_hit;
  logic                cfg_active_hit;
  logic [ CfgOffW-1:0] cfg_offset;
  logic [  DATA_W-1:0] cfg_value;
  logic                trace_hit;
  logic                trace_running;
  logic                trace_in_range;
  logic [ RecIdxW-1:0] trace_rec_idx;
  logic [WordIdxW-1:0] trace_word;

  assign cfg_offset = s1_addr_q[CfgOffW-1:0];
  assign cfg_staged_hit = (s1_addr_q >> CfgOffW) == CfgStagedUpper && cfg_offset_mapped(cfg_offset);
  assign cfg_active_hit = (s1_addr_q >> CfgOffW) == CfgActiveUpper && cfg_offset_mapped(cfg_offset);
  // Select the copy first so that one layout decode serves both regions. The two regions
  // differ in one address bit, so the copy select comes straight from a request flop.
  assign cfg_value = cfg_read(s1_addr_q[CfgCopyBit] ? active_i : staged_i, cfg_offset);

  assign trace_hit = (s1_addr_q >> WindowW) == TraceBaseUpper;
  assign trace_rec_idx = s1_addr_q[WindowW-1:WordIdxW];
  assign trace_word = s1_addr_q[WordIdxW-1:0];
  assign trace_running = (buf_i.state == CAP_PRE) || (buf_i.state == CAP_POST);
  assign trace_in_range = SP_POS_W'(trace_rec_idx) < buf_i.valid_count;

  // Read outcome. The value is taken in S1 in two halves, the fixed register and the
  // configuration word, each registered for S2, which selects between them: the read mux is
  // split over two stages and the read latency is unchanged.
  slave_err_e rd_cause;
  logic       rd_trace;

  always_comb begin
    rd_cause = SERR_NONE;
    rd_trace = 1'b0;
    if (fixed_hit || cfg_staged_hit || cfg_active_hit) begin
      rd_cause = SERR_NONE;
    end else if (trace_hit) begin
      // A running capture is reported before the range: in PRE and POST nothing is readable.
      if (trace_running) begin
        rd_cause = SERR_RD_TRACE_RUNNING;
      end else if (!trace_in_range) begin
        rd_cause = SERR_RD_TRACE_RANGE;
      end else begin
        rd_trace = 1'b1;
      end
    end else begin
      rd_cause = SERR_RD_UNMAPPED;
    end
  end

  // Write outcome: one action or one error. Each writable register is decoded straight from
  // the low-page bits, so the commands, which gate evaluation in the E cycle, stay shallow.
  logic       [COMMAND_VALUE_W-1:0] s1_cmd_code;
  logic                             wr_command;
  logic                             wr_irq_enable;
  logic                             wr_irq_pending;
  logic                             wr_sticky;
  logic                             wr_time_load_lo;
  logic                             wr_time_load_hi;
  logic                             cmd_code_bad;
  slave_err_e                       wr_cause;
  logic                             wr_staged;

  assign s1_cmd_code     = s1_wdata_q[COMMAND_VALUE_LSB+:COMMAND_VALUE_W];
  assign wr_command      = low_page && (fixed_off == FixedOffW'(REG_COMMAND));
  assign wr_irq_enable   = low_page && (fixed_off == FixedOffW'(REG_IRQ_ENABLE));
  assign wr_irq_pending  = low_page && (fixed_off == FixedOffW'(REG_IRQ_PENDING));
  assign wr_sticky       = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY));
  assign wr_time_load_lo = low_page && (fixed_off == FixedOffW'(REG_TIME_LOAD_LO));
  assign wr_time_load_hi = low_page && (fixed_off == FixedOffW'(REG_TIME_LOAD_HI));
  // Codes 0 and 7..15 name no command.
  assign cmd_code_bad    = (s1_cmd_code < CMD_ARM) || (s1_cmd_code > CmdLast);

  always_comb begin
    wr_cause  = SERR_NONE;
    wr_staged = 1'b0;
    if (fixed_hit) begin
      if (!fixed_wr_ok) begin
        wr_cause = SERR_WR_READ_ONLY;
      end else if (wr_command && cmd_code_bad) begin
        wr_cause = SERR_WR_BAD_COMMAND;
      end
    end else if (cfg_staged_hit) begin
      // Only a mapped staged offset is locked; an unmapped one stays WR_UNMAPPED below.
      if (commit_i.pending) begin
        wr_cause = SERR_WR_STAGED_LOCKED;
      end else begin
        wr_staged = 1'b1;
      end
    end else if (cfg_active_hit || trace_hit) begin
      wr_cause = SERR_WR_READ_ONLY;
    end else begin
      wr_cause = SERR_WR_UNMAPPED;
    end
  end

  logic       s1_cmd;
  slave_err_e s1_cause;
  logic       s1_error;

  assign s1_cmd = s1_write && wr_command;
  assign s1_cause = s1_read ? rd_cause : (s1_write ? wr_cause : SERR_NONE);
  assign s1_error = s1_cause != SERR_NONE;

  assign cmd_arm_o = s1_cmd && s1_cmd_code == CMD_ARM;
  assign cmd_disarm_o = s1_cmd && s1_cmd_code == CMD_DISARM;
  assign cmd_commit_o = s1_cmd && s1_cmd_code == CMD_COMMIT;
  assign cmd_cancel_o = s1_cmd && s1_cmd_code == CMD_CANCEL;
  assign cmd_sw_trig_o = s1_cmd && s1_cmd_code == CMD_SW_TRIGGER;
  assign cmd_clear_o = s1_cmd && s1_cmd_code == CMD_CLEAR;

  assign sticky_clr_o = (s1_write && wr_sticky) ?
      s1_wdata_q[FAULT_STICKY_VALUE_LSB+:FAULT_STICKY_VALUE_W] : '0;

  assign stg_we_o = s1_write & wr_staged;
  assign stg_cfg_o = cfg_merge(staged_i, cfg_offset, s1_wdata_q);

  assign rd_req_o = s1_read & rd_trace;
  assign rd_index_o = SP_POS_W'(trace_rec_idx);

  // -----------------------------------------------------------------------------------------
  // Time base: the load register pair and the high-word latches
  // -----------------------------------------------------------------------------------------
  logic rd_ts_lo;
  logic rd_trig_ts_lo;
  logic rd_ff_ts_lo;
  logic rd_serr_ts_lo;

  assign rd_ts_lo      = s1_read && low_page && (fixed_off == FixedOffW'(REG_TIMESTAMP));
  assign rd_trig_ts_lo = s1_read && low_page && (fixed_off == FixedOffW'(REG_TRIG_TS));
  assign rd_ff_ts_lo   = s1_read && low_page && (fixed_off == FixedOffW'(REG_FF_TS));
  assign rd_serr_ts_lo = s1_read && low_page && (fixed_off == FixedOffW'(REG_SERR_TS));

  // A REG_TIME_LOAD_HI write loads {written word, REG_TIME_LOAD_LO} at the end of its S1 cycle.
  assign time_load_o   = s1_write && wr_time_load_hi;
  assign time_value_o  = {s1_wdata_q[TIME_LOAD_HI_VALUE_LSB+:TIME_LOAD_HI_VALUE_W], time_load_lo_q};

  // The latches are not touched by CLEAR: only their low word's read writes them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_load_lo_q <= '0;
      ts_hi_q        <= '0;
      trig_ts_hi_q   <= '0;
      ff_ts_hi_q     <= '0;
      serr_ts_hi_q   <= '0;
    end else begin
      if (s1_write && wr_time_load_lo) begin
        time_load_lo_q <= s1_wdata_q[TIME_LOAD_LO_VALUE_LSB+:TIME_LOAD_LO_VALUE_W];
      end
      if (rd_ts_lo) begin
        ts_hi_q <= time_i[HiLsb+:HiW];
      end
      if (rd_trig_ts_lo) begin
        trig_ts_hi_q <= seq_i.trig_ts[HiLsb+:HiW];
      end
      if (rd_ff_ts_lo) begin
        ff_ts_hi_q <= bank_i.first.ts[HiLsb+:HiW];
      end
      if (rd_serr_ts_lo) begin
        serr_ts_hi_q <= serr_ts_q[HiLsb+:HiW];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Slave error log: first cause and address since reset or CLEAR, saturating count
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serr_cause_q <= SERR_NONE;
      serr_addr_q  <= '0;
      serr_count_q <= '0;
      serr_ts_q    <= '0;
    end else if (cmd_clear_o) begin
      serr_cause_q <= SERR_NONE;
      serr_addr_q  <= '0;
      serr_count_q <= '0;
      serr_ts_q    <= '0;
    end else if (s1_error) begin
      if (serr_cause_q == SERR_NONE) begin
        serr_cause_q <= s1_cause;
        serr_addr_q  <= s1_addr_q;
        serr_ts_q    <= time_i;
      end
      if (serr_count_q != '1) begin
        serr_count_q <= serr_count_q + SP_EVT_W'(1);
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Interrupts: an event in the cycle of a W1C keeps its pending bit set
  // -----------------------------------------------------------------------------------------
  logic [SP_NUM_IRQ-1:0] irq_event;
  logic [SP_NUM_IRQ-1:0] irq_pending_clr;
  logic [SP_NUM_IRQ-1:0] irq_pending_d;
  logic [SP_NUM_IRQ-1:0] irq_enable_d;
  logic                  irq_q;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FAULT] = evt_fault_i;
    irq_event[IRQ_TRIGGER] = evt_fire_i;
    irq_event[IRQ_CAPTURE_DONE] = evt_done_i;
    irq_event[IRQ_COMMIT_LANDED] = evt_landed_i;
    irq_event[IRQ_COMMIT_REJECTED] = evt_rejected_i;
    irq_event[IRQ_SLAVE_ERROR] = s1_error;
  end

  assign irq_pending_clr = (s1_write && wr_irq_pending) ?
      s1_wdata_q[IRQ_PENDING_VALUE_LSB+:IRQ_PENDING_VALUE_W] : '0;
  assign irq_pending_d = (irq_pending_q & ~irq_pending_clr) | irq_event;
  assign irq_enable_d = (s1_write && wr_irq_enable) ?
      s1_wdata_q[IRQ_ENABLE_VALUE_LSB+:IRQ_ENABLE_VALUE_W] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q  <= '0;
      irq_pending_q <= '0;
      irq_q         <= 1'b0;
    end else begin
      irq_enable_q  <= irq_enable_d;
      irq_pending_q <= irq_pending_d;
      irq_q         <= |(irq_pending_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // -----------------------------------------------------------------------------------------
  // S2 and S3: carry the read down while the trace RAM is read, then select the word
  // -----------------------------------------------------------------------------------------
  logic                s2_valid_q;
  logic [    ID_W-1:0] s2_id_q;
  logic                s2_err_q;
  logic                s2_trace_q;
  logic [WordIdxW-1:0] s2_word_q;
  logic                s2_fixed_q;
  logic                s2_cfg_q;
  logic [  DATA_W-1:0] s2_fixed_value_q;
  logic [  DATA_W-1:0] s2_cfg_value_q;
  logic [  DATA_W-1:0] s2_value;
  logic                s3_valid_q;
  logic [    ID_W-1:0] s3_id_q;
  logic                s3_err_q;
  logic                s3_trace_q;
  logic [WordIdxW-1:0] s3_word_q;
  logic [  DATA_W-1:0] s3_value_q;

  // A reset drops reads in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_read;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_id_q    <= s1_id_q;
    s2_err_q   <= rd_cause != SERR_NONE;
    s2_trace_q <= rd_trace;
    s2_word_q  <= trace_word;
    s2_fixed_q <= fixed_hit;
    s2_cfg_q   <= cfg_staged_hit || cfg_active_hit;
    s2_fixed_value_q <= fixed_value;
    s2_cfg_value_q <= cfg_value;
    s3_id_q    <= s2_id_q;
    s3_err_q   <= s2_err_q;
    s3_trace_q <= s2_trace_q;
    s3_word_q  <= s2_word_q;
    s3_value_q <= s2_value;
  end

  // Errors and trace reads carry a zero value; the trace word is selected in S3.
  assign s2_value = s2_fixed_q ? s2_fixed_value_q : (s2_cfg_q ? s2_cfg_value_q : '0);

  logic     [SP_RECORD_WORDS-1:0][SP_DATA_W-1:0] rec_words;
  slv_rsp_t                                      rsp_d;
  slv_rsp_t                                      rsp_q;

  assign rec_words = rd_data_i;

  // Response fields are zero whenever rvalid is low, and rdata is zero on an error.
  always_comb begin
    rsp_d = '0;
    if (s3_valid_q) begin
      rsp_d.rvalid = 1'b1;
      rsp_d.id = s3_id_q;
      rsp_d.err = s3_err_q;
      rsp_d.rdata = s3_trace_q ? rec_words[s3_word_q] : s3_value_q;
    end
  end

  // The response is an output: reset so that it is known and zero out of reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign slv_rsp_o = rsp_q;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic read_accept;
  logic rd_err;
  assign rd_err = rd_cause != SERR_NONE;
  assign read_accept = slv_req_i.req && slv_gnt_o && !slv_req_i.we;

  // The grant is high from the first cycle after reset on.
  gnt_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> slv_gnt_o);

  // Every accepted read is answered in the fourth cycle after its handshake, with its id.
  rsp_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_accept |-> ##4 (slv_rsp_o.rvalid && slv_rsp_o.id == $past(
      slv_req_i.id, 4
  )));

  // No response without a read accepted four cycles before (so responses stay in order).
  rsp_has_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slv_rsp_o.rvalid |-> $past(
      read_accept, 4
  ));

  rsp_idle_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slv_rsp_o.rvalid |-> slv_rsp_o == '0);

  rsp_err_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slv_rsp_o.err |-> slv_rsp_o.rdata == '0);

  // One request per cycle: at most one command, staged write, W1C or trace read.
  one_action_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        cmd_arm_o,
        cmd_disarm_o,
        cmd_commit_o,
        cmd_cancel_o,
        cmd_sw_trig_o,
        cmd_clear_o,
        stg_we_o,
        |sticky_clr_o,
        rd_req_o
      }
  ));

  // Capture and readout never share the RAM port.
  no_read_while_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_o |-> !((buf_i.state == CAP_PRE) || (buf_i.state == CAP_POST)));

  rd_index_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_o |-> rd_index_o < buf_i.valid_count);

  // The grant is low in the first cycle after reset, and high from the next on.
  gnt_low_after_reset_a :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !slv_gnt_o);

  // An error response is exactly a read decoded with a cause, and every cause is logged.
  rsp_err_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_read |-> ##3 (slv_rsp_o.err == $past(
      rd_err, 3
  )));
  error_logged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_error && !cmd_clear_o |=>
      (serr_cause_q != SERR_NONE) && (serr_count_q != '0));

  // irq_o is the enabled pending causes, and an event in the cycle of its W1C stays pending.
  irq_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_pending_q & irq_enable_q));
  irq_event_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   irq_event != '0 |=> (irq_pending_q & $past(
      irq_event
  )) == $past(
      irq_event
  ));

  no_staged_write_while_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stg_we_o |-> !commit_i.pending);

  // Each high-word latch changes only on its low word's read, and then takes the high word of
  // its value in that read's S1 cycle.
  ts_hi_only_on_low_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_ts_lo |=> $stable(ts_hi_q));
  trig_ts_hi_only_on_low_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_trig_ts_lo |=> $stable(trig_ts_hi_q));
  ff_ts_hi_only_on_low_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_ff_ts_lo |=> $stable(ff_ts_hi_q));
  serr_ts_hi_only_on_low_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_serr_ts_lo |=> $stable(serr_ts_hi_q));
  ts_hi_latched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ts_lo |=> ts_hi_q == $past(
      time_i[HiLsb+:HiW]
  ));
  trig_ts_hi_latched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_trig_ts_lo |=> trig_ts_hi_q == $past(
      seq_i.trig_ts[HiLsb+:HiW]
  ));
  ff_ts_hi_latched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_ff_ts_lo |=> ff_ts_hi_q == $past(
      bank_i.first.ts[HiLsb+:HiW]
  ));
  serr_ts_hi_latched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_serr_ts_lo |=> serr_ts_hi_q == $past(
      serr_ts_q[HiLsb+:HiW]
  ));
  // The error log's time is zero while the log is empty; a load needs its write.
  serr_ts_empty_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (serr_cause_q == SERR_NONE) |-> (serr_ts_q == '0));
  time_load_needs_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_load_o |-> s1_write && !s1_error);
`endif

endmodule
