// cmn_reg_decode: the S1 region decode of an instrument's register map (fixed low page, staged
// and active configuration regions, history window), the error cause of every read and write,
// and the frame's commands. The block decodes the fields of each region itself and hands back
// what it maps.

module cmn_reg_decode
  import cmn_pkg::*;
  import cmn_reg_pkg::*;
#(
    parameter  int unsigned ADDR_W      = CMN_ADDR_W,
    parameter  int unsigned HIST_DEPTH  = 64,
    parameter  int unsigned ENTRY_WORDS = 4,
    parameter  int unsigned HIST_BASE   = 'h1000,
    localparam int unsigned PosW        = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1,
    localparam int unsigned WordW       = (ENTRY_WORDS > 1) ? $clog2(ENTRY_WORDS) : 1,
    localparam int unsigned FixedOffW   = REG_FIXED_PAGE_W,
    localparam int unsigned CfgOffW     = $clog2(REG_CFG_REGION_WORDS)
) (
    input  logic                           clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                           s1_read_i,
    input  logic                           s1_write_i,
    input  logic      [        ADDR_W-1:0] s1_addr_i,
    input  logic                           fixed_known_i,
    input  logic                           fixed_wr_ok_i,
    input  logic      [COMMAND_CODE_W-1:0] cmd_code_i,
    input  logic                           cfg_mapped_i,
    input  logic                           commit_pending_i,
    input  cmn_hist_e                      hist_state_i,
    input  logic      [            PosW:0] hist_valid_i,
    output logic                           low_page_o,
    output logic      [     FixedOffW-1:0] fixed_off_o,
    output logic                           cmd_commit_o,
    output logic                           cmd_cancel_o,
    output logic                           cmd_clear_o,
    output logic                           cmd_rearm_o,
    output logic                           cmd_sw_trig_o,
    output logic                           irq_enable_we_o,
    output logic                           irq_pending_we_o,
    output logic      [       CfgOffW-1:0] cfg_offset_o,
    output logic                           cfg_copy_active_o,
    output logic                           cfg_hit_o,
    output logic      [          PosW-1:0] hist_index_o,
    output logic      [         WordW-1:0] hist_word_o,
    output cmn_serr_e                      rd_cause_o,
    output logic                           rd_hist_o,
    output cmn_serr_e                      wr_cause_o,
    output logic                           wr_staged_o
);

  localparam int unsigned WindowW = $clog2(HIST_DEPTH * ENTRY_WORDS);
  // The window is aligned to its own size, so its decode is one compare of the upper bits.
  localparam logic [ADDR_W-1:0] HistUpper = ADDR_W'(HIST_BASE >> WindowW);
  localparam logic [ADDR_W-1:0] CfgStagedUpper = ADDR_W'(REG_CFG_STAGED_BASE >> CfgOffW);
  localparam logic [ADDR_W-1:0] CfgActiveUpper = ADDR_W'(REG_CFG_ACTIVE_BASE >> CfgOffW);
  localparam int unsigned CfgCopyBit = $clog2(REG_CFG_ACTIVE_BASE);

  if ((HIST_DEPTH & (HIST_DEPTH - 1)) != 0 || HIST_DEPTH < 2) begin : gen_bad_depth
    $fatal(1, "cmn_reg_decode: HIST_DEPTH must be a power of two of at least 2");
  end
  if ((ENTRY_WORDS & (ENTRY_WORDS - 1)) != 0 || ENTRY_WORDS < 2) begin : gen_bad_entry
    $fatal(1, "cmn_reg_decode: ENTRY_WORDS must be a power of two of at least 2");
  end
  if ((64'(HIST_BASE) * 64'd2) > (64'd1 << ADDR_W)) begin : gen_bad_window
    $fatal(1, "cmn_reg_decode: the history window does not fit the register address space");
  end
  if (REG_CFG_ACTIVE_BASE != (1 << CfgCopyBit) || ((REG_CFG_STAGED_BASE >> CfgCopyBit) & 1) != 0)
  begin : gen_bad_regions
    $fatal(1, "cmn_reg_decode: the active region's base bit must tell the two regions apart");
  end

  // -----------------------------------------------------------------------------------------
  // Regions
  // -----------------------------------------------------------------------------------------
  logic fixed_hit;
  logic cfg_staged_hit;
  logic cfg_active_hit;
  logic hist_hit;
  logic hist_running;
  logic hist_in_range;

  logic wr_command;
  logic cmd_code_bad;
  logic s1_cmd;

  assign low_page_o = (s1_addr_i >> FixedOffW) == '0;
  assign fixed_off_o = s1_addr_i[FixedOffW-1:0];
  assign fixed_hit = low_page_o && fixed_known_i;
  // Each writable register of the frame is decoded straight from the low-page bits.
  assign wr_command = low_page_o && (fixed_off_o == FixedOffW'(REG_COMMAND));
  assign irq_enable_we_o = low_page_o && (fixed_off_o == FixedOffW'(REG_IRQ_ENABLE));
  assign irq_pending_we_o = low_page_o && (fixed_off_o == FixedOffW'(REG_IRQ_PENDING));

  assign cfg_offset_o = s1_addr_i[CfgOffW-1:0];
  assign cfg_staged_hit = (s1_addr_i >> CfgOffW) == CfgStagedUpper && cfg_mapped_i;
  assign cfg_active_hit = (s1_addr_i >> CfgOffW) == CfgActiveUpper && cfg_mapped_i;
  assign cfg_hit_o = cfg_staged_hit || cfg_active_hit;
  // The two regions differ in one address bit, so the copy select comes from a request flop
  // and one layout decode serves both.
  assign cfg_copy_active_o = s1_addr_i[CfgCopyBit];

  assign hist_hit = (s1_addr_i >> WindowW) == HistUpper;
  assign hist_index_o = s1_addr_i[WindowW-1:WordW];
  assign hist_word_o = s1_addr_i[WordW-1:0];
  assign hist_running = hist_state_i != CMN_HIST_FROZEN;
  assign hist_in_range = (PosW + 1)'(hist_index_o) < hist_valid_i;

  // -----------------------------------------------------------------------------------------
  // Error causes
  // -----------------------------------------------------------------------------------------
  // Read outcome: a running history is reported before the range.
  always_comb begin
    rd_cause_o = CMN_SERR_NONE;
    rd_hist_o  = 1'b0;
    if (fixed_hit || cfg_hit_o) begin
      rd_cause_o = CMN_SERR_NONE;
    end else if (hist_hit) begin
      if (hist_running) begin
        rd_cause_o = CMN_SERR_RD_HIST_RUNNING;
      end else if (!hist_in_range) begin
        rd_cause_o = CMN_SERR_RD_HIST_RANGE;
      end else begin
        rd_hist_o = 1'b1;
      end
    end else begin
      rd_cause_o = CMN_SERR_RD_UNMAPPED;
    end
  end

  // Write outcome: one action or one error.
  always_comb begin
    wr_cause_o  = CMN_SERR_NONE;
    wr_staged_o = 1'b0;
    if (fixed_hit) begin
      if (!fixed_wr_ok_i) begin
        wr_cause_o = CMN_SERR_WR_READ_ONLY;
      end else if (wr_command && cmd_code_bad) begin
        wr_cause_o = CMN_SERR_WR_BAD_COMMAND;
      end
    end else if (cfg_staged_hit) begin
      if (commit_pending_i) begin
        wr_cause_o = CMN_SERR_WR_STAGED_LOCKED;
      end else begin
        wr_staged_o = 1'b1;
      end
    end else if (cfg_active_hit || hist_hit) begin
      wr_cause_o = CMN_SERR_WR_READ_ONLY;
    end else begin
      wr_cause_o = CMN_SERR_WR_UNMAPPED;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Commands
  // -----------------------------------------------------------------------------------------
  // Codes 0 and 6..15 name no command.
  assign cmd_code_bad = (cmd_code_i < CMD_COMMIT) || (cmd_code_i > CMD_SW_TRIGGER);
  assign s1_cmd = s1_write_i && wr_command && !cmd_code_bad;
  assign cmd_commit_o = s1_cmd && cmd_code_i == CMD_COMMIT;
  assign cmd_cancel_o = s1_cmd && cmd_code_i == CMD_CANCEL;
  assign cmd_clear_o = s1_cmd && cmd_code_i == CMD_CLEAR;
  assign cmd_rearm_o = s1_cmd && cmd_code_i == CMD_REARM;
  assign cmd_sw_trig_o = s1_cmd && cmd_code_i == CMD_SW_TRIGGER;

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

  // Capture and readout never share the RAM port; reads only of held entries.
  a_no_read_while_running :
  assert property (s1_read_i && rd_hist_o |-> hist_state_i == CMN_HIST_FROZEN);
  a_read_in_range :
  assert property (s1_read_i && rd_hist_o |-> (PosW + 1)'(hist_index_o) < hist_valid_i);
  // A good read has one source; a history read is no error.
  a_read_one_source :
  assert property (s1_read_i |-> !(rd_hist_o && rd_cause_o != CMN_SERR_NONE));
  a_no_staged_write_while_pending :
  assert property (s1_write_i && wr_staged_o |-> !commit_pending_i && wr_cause_o == CMN_SERR_NONE);
  // A write with an error cause performs no command.
  a_bad_write_no_command :
  assert property (s1_write_i && wr_cause_o != CMN_SERR_NONE |-> !s1_cmd);
  a_cause_known :
  assert property (s1_read_i || s1_write_i |-> !$isunknown({rd_cause_o, wr_cause_o}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
