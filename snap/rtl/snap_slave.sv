// snap_slave: register map of the state snapshot chain on the common register front end:
// identification, commands, status, sticky bits and counters, the first-violation record, the
// time base, the results of the passes, the configuration regions and the memory window.

module snap_slave
  import cmn_pkg::*;
  import cmn_reg_pkg::*;
  import snap_pkg::*;
  import snap_reg_pkg::*;
#(
    parameter  int unsigned  SEGMENTS   = SNAP_SEGMENTS,
    parameter  int unsigned  CHAIN_W    = SNAP_CHAIN_W,
    parameter  snap_w_tab_t  SEG_W_TAB  = snap_uniform_w(SNAP_SEGW_W'(SNAP_SEG_W)),
    parameter  snap_id_tab_t SEG_ID_TAB = snap_default_ids(),
    parameter  int unsigned  SNAP_WORDS = SNAP_DEF_WORDS,
    localparam int unsigned  Lines      = SNAP_WORDS / SNAP_LINE_WORDS,
    localparam int unsigned  LineW      = (Lines > 1) ? $clog2(Lines) : 1,
    parameter  type          slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type          slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                                                clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                                            slv_req_i,
    output logic                                                slv_gnt_o,
    output slv_rsp_t                                            slv_rsp_o,
    input  logic        [        CMN_TIME_W-1:0]                time_i,
    output logic                                                time_load_o,
    output logic        [        CMN_TIME_W-1:0]                time_load_value_o,
    output logic                                                cmd_commit_o,
    output logic                                                cmd_cancel_o,
    output logic                                                cmd_clear_o,
    output logic                                                cmd_rearm_o,
    output logic                                                cmd_sw_trig_o,
    output logic                                                cmd_test_o,
    output logic        [   SNAP_NUM_FAULTS-1:0]                sticky_clr_o,
    output logic                                                stg_we_o,
    output snap_cfg_t                                           stg_cfg_o,
    input  snap_cfg_t                                           staged_i,
    input  snap_cfg_t                                           active_i,
    // The lanes of the geometry are in the configuration's chain_w field.
    // verilator lint_off UNUSEDSIGNAL
    input  snap_geom_t                                          geom_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cmn_commit_e                                         commit_state_i,
    input  logic        [     SNAP_REASON_W-1:0]                commit_reason_i,
    input  logic                                                reject_err_i,
    input  logic                                                commit_pending_i,
    input  logic        [         CMN_EVT_W-1:0]                land_count_i,
    input  logic        [   SNAP_NUM_FAULTS-1:0]                sticky_i,
    input  logic        [   SNAP_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count_i,
    input  logic                                                fv_valid_i,
    input  snap_viol_t                                          fv_i,
    input  logic        [        CMN_TIME_W-1:0]                fv_time_i,
    input  logic                                                fault_pin_i,
    input  logic                                                running_i,
    input  logic                                                selecting_i,
    input  logic                                                testing_i,
    input  logic                                                full_i,
    input  logic                                                wrapped_i,
    input  logic                                                rearm_pend_i,
    input  logic                                                test_pend_i,
    input  logic        [               LineW:0]                mem_valid_i,
    input  logic        [               LineW:0]                mem_next_i,
    input  logic        [             LineW-1:0]                mem_last_i,
    input  logic        [                  15:0]                held_i,
    input  logic        [                  15:0]                seq_i,
    input  logic        [      SNAP_BEATS_W-1:0]                dump_cycles_i,
    input  logic        [        SNAP_LEN_W-1:0]                test_len_i,
    input  logic                                                test_returned_i,
    input  logic                                                test_pattern_i,
    input  logic                                                test_ended_i,
    input  logic        [                  31:0]                readback_i,
    output logic                                                mem_rd_req_o,
    output logic        [             LineW-1:0]                mem_rd_line_o,
    input  logic        [SNAP_LINE_WORDS*32-1:0]                mem_rdata_i,
    input  logic        [      SNAP_NUM_IRQ-1:0]                irq_event_i,
    output logic                                                irq_o
);

  // -------------------------------------------------------------------------------------------
  // Address map geometry
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AddrW = CMN_ADDR_W;
  localparam int unsigned DataW = CMN_DATA_W;
  localparam int unsigned WordW = $clog2(SNAP_LINE_WORDS);
  localparam int unsigned MemBase = snap_mem_base(SNAP_WORDS);
  localparam int unsigned CfgOffW = $clog2(REG_CFG_REGION_WORDS);
  localparam int unsigned FixedOffW = REG_FIXED_PAGE_W;
  localparam logic [31:0] SegMask = snap_cfg_reset(SEGMENTS, 6'(CHAIN_W)).mask;
  localparam int unsigned CapLat = SEGMENTS + 1;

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
  logic                         rd_mem;
  logic      [       WordW-1:0] mem_word;
  logic                         irq_enable_we;
  logic                         irq_pending_we;
  logic      [SNAP_NUM_IRQ-1:0] irq_enable;
  logic      [SNAP_NUM_IRQ-1:0] irq_pending;
  // The front end reports each logged error itself; the map does not use the pulse.
  // verilator lint_off UNUSEDSIGNAL
  logic                         serr_event;
  // verilator lint_on UNUSEDSIGNAL
  cmn_serr_e                    serr_cause;
  logic      [       AddrW-1:0] serr_addr;
  logic      [  CMN_TIME_W-1:0] serr_time;
  logic      [   CMN_EVT_W-1:0] serr_count;

  cmn_reg_front #(
      .ADDR_W         (AddrW),
      .DATA_W         (DataW),
      .ID_W           (CMN_ID_W),
      .NUM_IRQ        (SNAP_NUM_IRQ),
      .IRQ_SLAVE_ERROR(IRQ_SLAVE_ERROR),
      .RAM_WORDS      (SNAP_LINE_WORDS),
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
      .rd_ram_i        (rd_mem),
      .rd_word_i       (mem_word),
      .ram_rdata_i     (mem_rdata_i),
      .wr_cause_i      (wr_cause),
      .time_i          (time_i),
      .clear_i         (cmd_clear_o),
      .irq_event_i     (irq_event_i),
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

  function automatic logic [DataW-1:0] cfg_read(snap_cfg_t cfg, logic [CfgOffW-1:0] offset);
    logic [DataW-1:0] value;
    value = '0;
    case (offset)
      CfgOffW'(CFG_FAULT_EN): value[FAULT_EN_LSB+:FAULT_EN_W] = cfg.fault_en;
      CfgOffW'(CFG_CTRL): begin
        value[CTRL_TRIG_IN_EN_LSB]              = cfg.trig_in_en;
        value[CTRL_PERIODIC_EN_LSB]             = cfg.periodic_en;
        value[CTRL_STOP_WHEN_FULL_LSB]          = cfg.stop_when_full;
        value[CTRL_CHAIN_W_LSB+:CTRL_CHAIN_W_W] = cfg.chain_w;
      end
      CfgOffW'(CFG_SELECT):   value = cfg.mask;
      CfgOffW'(CFG_PERIOD):   value = cfg.period;
      default:                value = '0;
    endcase
    return value;
  endfunction

  // The staged copy with the addressed field replaced; reserved bits of the word are ignored.
  function automatic snap_cfg_t cfg_merge(snap_cfg_t cfg, logic [CfgOffW-1:0] offset,
                                          logic [DataW-1:0] wdata);
    snap_cfg_t merged;
    merged = cfg;
    case (offset)
      CfgOffW'(CFG_FAULT_EN): merged.fault_en = wdata[FAULT_EN_LSB+:FAULT_EN_W];
      CfgOffW'(CFG_CTRL): begin
        merged.trig_in_en     = wdata[CTRL_TRIG_IN_EN_LSB];
        merged.periodic_en    = wdata[CTRL_PERIODIC_EN_LSB];
        merged.stop_when_full = wdata[CTRL_STOP_WHEN_FULL_LSB];
        merged.chain_w        = wdata[CTRL_CHAIN_W_LSB+:CTRL_CHAIN_W_W];
      end
      CfgOffW'(CFG_SELECT):   merged.mask = wdata & SegMask;
      CfgOffW'(CFG_PERIOD):   merged.period = wdata;
      default:                merged = cfg;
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
      FixedOffW'(REG_MAGIC): fixed_value = SNAP_MAGIC;
      FixedOffW'(REG_VERSION): fixed_value = SNAP_VERSION;
      FixedOffW'(REG_PARAM): begin
        fixed_value[PARAM_SEGMENTS_LSB+:PARAM_SEGMENTS_W] = PARAM_SEGMENTS_W'(SEGMENTS);
        fixed_value[PARAM_CHAIN_W_LSB+:PARAM_CHAIN_W_W]   = PARAM_CHAIN_W_W'(CHAIN_W);
        fixed_value[PARAM_CAP_LAT_LSB+:PARAM_CAP_LAT_W]   = PARAM_CAP_LAT_W'(CapLat);
      end
      FixedOffW'(REG_PARAM_WORDS): fixed_value = SNAP_WORDS;
      FixedOffW'(REG_PARAM_MEM_BASE): fixed_value = MemBase;
      FixedOffW'(REG_PARAM_CODES): begin
        fixed_value[PARAM_CODES_FAULTS_LSB+:PARAM_CODES_FAULTS_W] =
            PARAM_CODES_FAULTS_W'(SNAP_NUM_FAULTS);
        fixed_value[PARAM_CODES_CNT_W_LSB+:PARAM_CODES_CNT_W_W] = PARAM_CODES_CNT_W_W'(CMN_EVT_W);
        fixed_value[PARAM_CODES_REASONS_LSB+:PARAM_CODES_REASONS_W] =
            PARAM_CODES_REASONS_W'(SNAP_NUM_REASONS);
      end
      FixedOffW'(REG_COMMAND): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_IRQ_ENABLE): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_LSB+:IRQ_W] = irq_enable;
      end
      FixedOffW'(REG_IRQ_PENDING): begin
        fixed_wr_ok = 1'b1;
        fixed_value[IRQ_LSB+:IRQ_W] = irq_pending;
      end
      FixedOffW'(REG_CHAIN_TEST): fixed_wr_ok = 1'b1;
      FixedOffW'(REG_STATUS): begin
        fixed_value[STATUS_HIST_STATE_LSB+:STATUS_HIST_STATE_W] =
            running_i ? CMN_HIST_RECORDING : CMN_HIST_FROZEN;
        fixed_value[STATUS_FAULT_LSB] = fault_pin_i;
        fixed_value[STATUS_FV_VALID_LSB] = fv_valid_i;
        fixed_value[STATUS_HELD_LSB] = held_i != '0;
        fixed_value[STATUS_RUNNING_LSB] = running_i;
        fixed_value[STATUS_SELECTING_LSB] = selecting_i;
        fixed_value[STATUS_TESTING_LSB] = testing_i;
        fixed_value[STATUS_FULL_LSB] = full_i;
        fixed_value[STATUS_WRAPPED_LSB] = wrapped_i;
        fixed_value[STATUS_REARM_PEND_LSB] = rearm_pend_i;
        fixed_value[STATUS_TEST_PEND_LSB] = test_pend_i;
      end
      FixedOffW'(REG_HIST_VALID): fixed_value = 32'(mem_valid_i);
      FixedOffW'(REG_HIST_WPTR): fixed_value = 32'(mem_next_i);
      FixedOffW'(REG_HIST_TRIG): begin
        fixed_value[HIST_TRIG_LAST_LSB+:HIST_TRIG_LAST_W] = HIST_TRIG_LAST_W'(mem_last_i);
        fixed_value[HIST_TRIG_HELD_LSB] = held_i != '0;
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
      FixedOffW'(REG_FAULT_STICKY): begin
        fixed_wr_ok = 1'b1;
        fixed_value[FAULT_STICKY_LSB+:FAULT_STICKY_W] = sticky_i;
      end
      FixedOffW'(REG_FV_INFO): begin
        fixed_value[FV_INFO_CODE_LSB+:FV_INFO_CODE_W] = fv_i.code;
        fixed_value[FV_INFO_SEG_LSB+:FV_INFO_SEG_W] = fv_i.seg;
        fixed_value[FV_INFO_VALID_LSB] = fv_valid_i;
      end
      FixedOffW'(REG_FV_POS): fixed_value[FV_POS_LSB+:FV_POS_W] = fv_i.pos;
      FixedOffW'(REG_FV_SEEN): fixed_value = fv_i.seen;
      FixedOffW'(REG_FV_TIME): fixed_value = fv_time_i[31:0];
      FixedOffW'(REG_FV_TIME_HI): fixed_value = fv_hi;
      FixedOffW'(REG_SERR_INFO): begin
        fixed_value[SERR_INFO_CAUSE_LSB+:SERR_INFO_CAUSE_W] = serr_cause;
        fixed_value[SERR_INFO_COUNT_LSB+:SERR_INFO_COUNT_W] = serr_count;
      end
      FixedOffW'(REG_SERR_ADDR): fixed_value[SERR_ADDR_LSB+:SERR_ADDR_W] = serr_addr;
      FixedOffW'(REG_SERR_TIME): fixed_value = serr_time[31:0];
      FixedOffW'(REG_SERR_TIME_HI): fixed_value = serr_hi;
      FixedOffW'(REG_SNAP_HELD): begin
        fixed_value[SNAP_HELD_COUNT_LSB+:SNAP_HELD_COUNT_W] = held_i;
        fixed_value[SNAP_HELD_SEQ_LSB+:SNAP_HELD_SEQ_W] = seq_i;
      end
      FixedOffW'(REG_SNAP_GEOM): begin
        fixed_value[SNAP_GEOM_PWORDS_LSB+:SNAP_GEOM_PWORDS_W] = geom_i.pwords;
        fixed_value[SNAP_GEOM_LINES_LSB+:SNAP_GEOM_LINES_W]   = geom_i.lines;
      end
      FixedOffW'(REG_DUMP_BEATS): fixed_value[DUMP_LSB+:DUMP_W] = geom_i.beats;
      FixedOffW'(REG_DUMP_CYCLES): fixed_value[DUMP_LSB+:DUMP_W] = dump_cycles_i;
      FixedOffW'(REG_CHAIN_LEN): begin
        fixed_value[CHAIN_LEN_LEN_LSB+:CHAIN_LEN_LEN_W] = test_len_i;
        fixed_value[CHAIN_LEN_RETURNED_LSB] = test_returned_i;
        fixed_value[CHAIN_LEN_PATTERN_LSB] = test_pattern_i;
        fixed_value[CHAIN_LEN_ENDED_LSB] = test_ended_i;
      end
      FixedOffW'(REG_SEL_READBACK): fixed_value = readback_i;
      default: begin
        fixed_known = 1'b0;
        for (int code = 0; code < SNAP_NUM_FAULTS; code++) begin
          if (fixed_off == FixedOffW'(REG_FAULT_COUNT0 + code)) begin
            fixed_known = 1'b1;
            fixed_value[COUNT_LSB+:COUNT_W] = count_i[code];
          end
        end
        for (int seg = 0; seg < SNAP_MAX_SEGMENTS; seg++) begin
          if (seg < int'(SEGMENTS) && fixed_off == FixedOffW'(REG_SEG_TABLE0 + seg)) begin
            fixed_known = 1'b1;
            fixed_value[SEG_TABLE_ID_LSB+:SEG_TABLE_ID_W] = SEG_ID_TAB[seg];
            fixed_value[SEG_TABLE_W_LSB+:SEG_TABLE_W_W] = SEG_W_TAB[seg];
          end
        end
      end
    endcase
  end

  // Region decode and error causes.
  logic               cfg_copy_active;
  logic [CfgOffW-1:0] cfg_offset;
  logic [  LineW-1:0] mem_line;
  logic               wr_staged;

  cmn_reg_decode #(
      .ADDR_W     (AddrW),
      .HIST_DEPTH (Lines),
      .ENTRY_WORDS(SNAP_LINE_WORDS),
      .HIST_BASE  (MemBase)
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
      .hist_state_i     (running_i ? CMN_HIST_RECORDING : CMN_HIST_FROZEN),
      .hist_valid_i     (mem_valid_i),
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
      .hist_index_o     (mem_line),
      .hist_word_o      (mem_word),
      .rd_cause_o       (rd_cause),
      .rd_hist_o        (rd_mem),
      .wr_cause_o       (wr_cause),
      .wr_staged_o      (wr_staged)
  );

  assign cfg_value = cfg_read(cfg_copy_active ? active_i : staged_i, cfg_offset);

  // Writes of this map's own registers, decoded straight from the low-page bits; the write's
  // error cause comes from the decode.
  logic wr_sticky;
  logic wr_test;

  assign wr_sticky = low_page && (fixed_off == FixedOffW'(REG_FAULT_STICKY));
  assign wr_test = low_page && (fixed_off == FixedOffW'(REG_CHAIN_TEST));

  assign sticky_clr_o = (s1_write && wr_sticky) ? s1_wdata[FAULT_STICKY_LSB+:FAULT_STICKY_W] : '0;
  assign cmd_test_o = s1_write && wr_test;

  assign stg_we_o = s1_write && wr_staged;
  assign stg_cfg_o = cfg_merge(staged_i, cfg_offset, s1_wdata);

  assign mem_rd_req_o = s1_read && rd_mem;
  assign mem_rd_line_o = mem_line;

  // -------------------------------------------------------------------------------------------
  // Load register and high-word latches of the 64-bit values
  // -------------------------------------------------------------------------------------------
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

  // One request per cycle: at most one command, staged write, W1C, load or memory read.
  a_one_action :
  assert property ($onehot0(
      {
        cmd_commit_o,
        cmd_cancel_o,
        cmd_clear_o,
        cmd_rearm_o,
        cmd_sw_trig_o,
        cmd_test_o,
        stg_we_o,
        |sticky_clr_o,
        time_load_o,
        mem_rd_req_o
      }
  ));
  // A dropped write acts on nothing; a memory read only when no dump writes.
  a_bad_write_no_action :
  assert property (s1_write && wr_cause != CMN_SERR_NONE |-> !stg_we_o &&
                   sticky_clr_o == '0 && !time_load_o && !cmd_test_o);
  a_mem_read_idle :
  assert property (mem_rd_req_o |-> !running_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
