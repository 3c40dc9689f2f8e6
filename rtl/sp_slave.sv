// sp_slave: register file and trace readout on a request/grant slave port.
// Four-stage read pipeline (S0 request flops, S1 decode, S2 RAM, S3 word select), posted
// writes acting in S1, the slave error log and the interrupt controller.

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
  if (DATA_W < SP_REG_W || ID_W > 8 || ADDR_W > 32) begin : gen_bad_reg_fit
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
          value[1:0] = cfg.capture_mode;
          value[4] = cfg.raw_win_only;
          value[13:8] = cfg.fault_en;
          value[19:16] = cfg.stage_count;
        end
        CfgOffW'(CFG_PRE_COUNT): value[15:0] = cfg.pre_count;
        CfgOffW'(CFG_GNT_LIMIT): value[15:0] = cfg.gnt_limit;
        CfgOffW'(CFG_WIN_LO): value[SP_ADDR_W-1:0] = cfg.win_lo;
        CfgOffW'(CFG_WIN_HI): value[SP_ADDR_W-1:0] = cfg.win_hi;
        default: value = '0;
      endcase
    end else begin
      case (word)
        StgWordW'(STG_CTRL): begin
          value[6:0] = stage_cfg.ctrl_mask;
          value[14:8] = stage_cfg.ctrl_value;
          value[21:16] = stage_cfg.fault_mask;
          value[24] = stage_cfg.rsp_sel;
          value[25] = stage_cfg.invert;
          value[26] = stage_cfg.consecutive;
        end
        StgWordW'(STG_REPEAT): value[SP_CNT_W-1:0] = stage_cfg.repeat_count;
        StgWordW'(STG_TIMEOUT): value[SP_CNT_W-1:0] = stage_cfg.timeout;
        StgWordW'(STG_ADDR_MASK): value[SP_ADDR_W-1:0] = stage_cfg.addr_mask;
        StgWordW'(STG_ADDR_VALUE): value[SP_ADDR_W-1:0] = stage_cfg.addr_value;
        StgWordW'(STG_DATA_MASK): value[SP_DATA_W-1:0] = stage_cfg.data_mask;
        StgWordW'(STG_DATA_VALUE): value[SP_DATA_W-1:0] = stage_cfg.data_value;
        StgWordW'(STG_ID): begin
          value[SP_ID_W-1:0] = stage_cfg.id_mask;
          value[SP_ID_W+7:8] = stage_cfg.id_value;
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
          merged.capture_mode = capture_mode_e'(wdata[1:0]);
          merged.raw_win_only = wdata[4];
          merged.fault_en = wdata[13:8];
          merged.stage_count = wdata[19:16];
        end
        CfgOffW'(CFG_PRE_COUNT): merged.pre_count = wdata[15:0];
        CfgOffW'(CFG_GNT_LIMIT): merged.gnt_limit = wdata[15:0];
        CfgOffW'(CFG_WIN_LO): merged.win_lo = wdata[SP_ADDR_W-1:0];
        CfgOffW'(CFG_WIN_HI): merged.win_hi = wdata[SP_ADDR_W-1:0];
        default: merged = cfg;
      endcase
    end else begin
      for (int unsigned stage_idx = 0; stage_idx < SP_TRIG_STAGES; stage_idx++) begin
        if (cfg_is_stage(offset, stage_idx)) begin
          case (word)
            StgWordW'(STG_CTRL): begin
              merged.stage[stage_idx].ctrl_mask = wdata[6:0];
              merged.stage[stage_idx].ctrl_value = wdata[14:8];
              merged.stage[stage_idx].fault_mask = wdata[21:16];
              merged.stage[stage_idx].rsp_sel = wdata[24];
              merged.stage[stage_idx].invert = wdata[25];
              merged.stage[stage_idx].consecutive = wdata[26];
            end
            StgWordW'(STG_REPEAT): merged.stage[stage_idx].repeat_count = wdata[SP_CNT_W-1:0];
            StgWordW'(STG_TIMEOUT): merged.stage[stage_idx].timeout = wdata[SP_CNT_W-1:0];
            StgWordW'(STG_ADDR_MASK): merged.stage[stage_idx].addr_mask = wdata[SP_ADDR_W-1:0];
            StgWordW'(STG_ADDR_VALUE): merged.stage[stage_idx].addr_value = wdata[SP_ADDR_W-1:0];
            StgWordW'(STG_DATA_MASK): merged.stage[stage_idx].data_mask = wdata[SP_DATA_W-1:0];
            StgWordW'(STG_DATA_VALUE): merged.stage[stage_idx].data_value = wdata[SP_DATA_W-1:0];
            StgWordW'(STG_ID): begin
              merged.stage[stage_idx].id_mask  = wdata[SP_ID_W-1:0];
              merged.stage[stage_idx].id_value = wdata[SP_ID_W+7:8];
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

  assign s1_read  = s1_valid_q & ~s1_we_q;
  assign s1_write = s1_valid_q & s1_we_q;

  // Fixed registers: identification, commands, status, fault and error log, all in the low
  // page 0x000-0x07F. The page is one compare of the upper address bits; the register is
  // decoded from the low bits only.
  localparam int unsigned FixedOffW = 7;
  localparam logic [3:0] CmdLast = CMD_CLEAR;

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
      FixedOffW'(REG_MAGIC): fixed_value[31:0] = SP_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value[31:0] = SP_VERSION;
      FixedOffW'(REG_PARAM_WIDTHS): begin
        fixed_value[7:0]   = 8'(ADDR_W);
        fixed_value[15:8]  = 8'(DATA_W);
        fixed_value[23:16] = 8'(ID_W);
        fixed_value[31:24] = 8'(CNT_W);
      end
      FixedOffW'(REG_PARAM_COUNTS): begin
        fixed_value[7:0]   = 8'(OUTSTANDING);
        fixed_value[15:8]  = 8'(WR_TRACK);
        fixed_value[23:16] = 8'(TRIG_STAGES);
        fixed_value[31:24] = 8'(RecordWords);
      end
      FixedOffW'(REG_PARAM_DEPTH): fixed_value[31:0] = TRACE_DEPTH;
      FixedOffW'(REG_PARAM_GNT): begin
        fixed_value[15:0]  = 16'(MAX_GNT_LAT);
        fixed_value[16]    = AUTO_ARM;
        fixed_value[31:24] = 8'(SP_TS_W);
      end
      FixedOffW'(REG_PARAM_TRACE_BASE): fixed_value[31:0] = TraceBase;
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[SP_NUM_IRQ-1:0] = irq_enable_q;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[SP_NUM_IRQ-1:0] = irq_pending_q;
      end
      FixedOffW'(REG_CAPTURE): begin
        fixed_value[1:0] = buf_i.state;
        fixed_value[8+:SP_STAGE_W] = seq_i.stage;
        fixed_value[16] = buf_i.triggered;
      end
      FixedOffW'(REG_TRACE_VALID): fixed_value[SP_POS_W-1:0] = buf_i.valid_count;
      FixedOffW'(REG_TRACE_OLDEST): fixed_value[SP_POS_W-1:0] = buf_i.oldest;
      FixedOffW'(REG_TRACE_TRIG): begin
        fixed_value[15:0] = buf_i.trig_index;
        fixed_value[31]   = buf_i.triggered;
      end
      FixedOffW'(REG_TRACE_WPTR): fixed_value[SP_POS_W-1:0] = buf_i.wptr;
      FixedOffW'(REG_TIMESTAMP): fixed_value[31:0] = 32'(buf_i.ts);
      FixedOffW'(REG_TRIG_COUNT): fixed_value[SP_EVT_W-1:0] = seq_i.trig_count;
      FixedOffW'(REG_TRIG_TS): fixed_value[31:0] = 32'(seq_i.trig_ts);
      FixedOffW'(REG_COMMIT_STATUS): begin
        fixed_value[2:0]  = commit_i.state;
        fixed_value[11:8] = commit_i.reason;
        fixed_value[16]   = commit_i.reject_err;
      end
      FixedOffW'(REG_COMMIT_COUNT): fixed_value[SP_EVT_W-1:0] = commit_i.land_count;
      FixedOffW'(REG_FAULT_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[SP_NUM_FAULTS-1:0] = bank_i.sticky;
      end
      FixedOffW'(REG_FF_INFO): begin
        fixed_value[SP_NUM_FAULTS-1:0] = bank_i.first.fault;
        fixed_value[31] = bank_i.first.valid;
      end
      FixedOffW'(REG_FF_TS): fixed_value[31:0] = 32'(bank_i.first.ts);
      FixedOffW'(REG_FF_ID): begin
        fixed_value[SP_ID_W-1:0]   = bank_i.first.req_id;
        fixed_value[8+:SP_ID_W] = bank_i.first.rsp_id;
      end
      FixedOffW'(REG_FF_ADDR): fixed_value[SP_ADDR_W-1:0] = bank_i.first.addr;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[2:0]   = serr_cause_q;
        fixed_value[31:16] = serr_count_q;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[ADDR_W-1:0] = serr_addr_q;
      default: begin
        fixed_known = 1'b0;
        for (int fault_idx = 0; fault_idx < SP_NUM_FAULTS; fault_idx++) begin
          if (fixed_off == FixedOffW'(REG_FAULT_COUNT0 + fault_idx)) begin
            fixed_known = 1'b1;
            fixed_value[SP_EVT_W-1:0] = bank_i.count[fault_idx];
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
  logic       wr_command;
  logic       wr_irq_enable;
  logic       wr_irq_pending;
  logic       wr_sticky;
  logic       cmd_code_bad;
  slave_err_e wr_cause;
  logic       wr_staged;

  assign wr_command     = low_page && (fixed_off == FixedOffW'(REG_COMMAND));
  assign wr_irq_enable  = low_page && (fixed_off == FixedOffW'(REG_IRQ_ENABLE));
  assign wr_irq_pending = low_page && (fixed_off == FixedOffW'(REG_IRQ_PENDING));
  assign wr_sticky      = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY));
  // Codes 0 and 7..15 name no command.
  assign cmd_code_bad   = (s1_wdata_q[3:0] < CMD_ARM) || (s1_wdata_q[3:0] > CmdLast);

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

  logic             s1_cmd;
  logic       [3:0] s1_cmd_code;
  slave_err_e       s1_cause;
  logic             s1_error;

  assign s1_cmd = s1_write && wr_command;
  assign s1_cmd_code = s1_wdata_q[3:0];
  assign s1_cause = s1_read ? rd_cause : (s1_write ? wr_cause : SERR_NONE);
  assign s1_error = s1_cause != SERR_NONE;

  assign cmd_arm_o = s1_cmd && s1_cmd_code == CMD_ARM;
  assign cmd_disarm_o = s1_cmd && s1_cmd_code == CMD_DISARM;
  assign cmd_commit_o = s1_cmd && s1_cmd_code == CMD_COMMIT;
  assign cmd_cancel_o = s1_cmd && s1_cmd_code == CMD_CANCEL;
  assign cmd_sw_trig_o = s1_cmd && s1_cmd_code == CMD_SW_TRIGGER;
  assign cmd_clear_o = s1_cmd && s1_cmd_code == CMD_CLEAR;

  assign sticky_clr_o = (s1_write && wr_sticky) ? s1_wdata_q[SP_NUM_FAULTS-1:0] : '0;

  assign stg_we_o = s1_write & wr_staged;
  assign stg_cfg_o = cfg_merge(staged_i, cfg_offset, s1_wdata_q);

  assign rd_req_o = s1_read & rd_trace;
  assign rd_index_o = SP_POS_W'(trace_rec_idx);

  // -----------------------------------------------------------------------------------------
  // Slave error log: first cause and address since reset or CLEAR, saturating count
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serr_cause_q <= SERR_NONE;
      serr_addr_q  <= '0;
      serr_count_q <= '0;
    end else if (cmd_clear_o) begin
      serr_cause_q <= SERR_NONE;
      serr_addr_q  <= '0;
      serr_count_q <= '0;
    end else if (s1_error) begin
      if (serr_cause_q == SERR_NONE) begin
        serr_cause_q <= s1_cause;
        serr_addr_q  <= s1_addr_q;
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

  assign irq_pending_clr = (s1_write && wr_irq_pending) ? s1_wdata_q[SP_NUM_IRQ-1:0] : '0;
  assign irq_pending_d = (irq_pending_q & ~irq_pending_clr) | irq_event;
  assign irq_enable_d = (s1_write && wr_irq_enable) ? s1_wdata_q[SP_NUM_IRQ-1:0] : irq_enable_q;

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
`endif

endmodule
