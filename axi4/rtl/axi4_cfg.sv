// axi4_cfg: configuration of the AXI4 checker bank on the common shadow. Validates the staged
// copy (the freeze count against the ring, no zero limit); a valid COMMIT lands in its
// command cycle, since no check keeps state that depends on a limit.

module axi4_cfg
  import cmn_pkg::*;
  import axi4_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = AX_HIST_DEPTH
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          stg_we_i,
    input  axi4_cfg_t                     stg_cfg_i,
    input  logic                          commit_i,
    input  logic                          cancel_i,
    input  logic                          clear_i,
    output axi4_cfg_t                     staged_o,
    output axi4_cfg_t                     active_o,
    output cmn_commit_e                   state_o,
    output logic        [AX_REASON_W-1:0] reason_o,
    output logic                          reject_err_o,
    output logic                          pending_o,
    output logic        [  CMN_EVT_W-1:0] land_count_o,
    output logic                          landed_o,
    output logic                          rejected_o
);

  if (HIST_DEPTH < 2 || HIST_DEPTH > 65536) begin : gen_bad_depth
    $fatal(1, "axi4_cfg: HIST_DEPTH must be 2 to 65536 for the 16-bit freeze count");
  end

  localparam axi4_cfg_t CfgReset = axi4_cfg_default(HIST_DEPTH);
  localparam logic [AX_EVT_W-1:0] FreezeMax = AX_EVT_W'(HIST_DEPTH - 1);

  // Lowest failing reason code of a configuration, AX_REASON_NONE when valid. The enables
  // and the trigger input bit take any value.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AX_REASON_W-1:0] check_cfg(axi4_cfg_t cfg);
    logic [AX_REASON_W-1:0] reason;
    reason = AX_REASON_NONE;
    if (cfg.rd_limit == '0) begin
      reason = AX_REASON_RD_LIMIT_ZERO;
    end
    if (cfg.wr_limit == '0) begin
      reason = AX_REASON_WR_LIMIT_ZERO;
    end
    if (cfg.ready_limit == '0) begin
      reason = AX_REASON_READY_LIMIT_ZERO;
    end
    if (cfg.freeze_count > FreezeMax) begin
      reason = AX_REASON_FREEZE_ABOVE_DEPTH;
    end
    return reason;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  axi4_cfg_t                   staged;
  logic      [AX_REASON_W-1:0] staged_reason;

  assign staged_reason = check_cfg(staged);

  cmn_cfg_shadow #(
      .cfg_t    (axi4_cfg_t),
      .CFG_RESET(CfgReset),
      .REASON_W (AX_REASON_W)
  ) u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stg_we_i       (stg_we_i),
      .stg_cfg_i      (stg_cfg_i),
      .commit_i       (commit_i),
      .cancel_i       (cancel_i),
      .clear_i        (clear_i),
      .land_en_i      (1'b1),
      .staged_valid_i (staged_reason == AX_REASON_NONE),
      .staged_reason_i(staged_reason),
      .staged_o       (staged),
      .active_o       (active_o),
      .state_o        (state_o),
      .reason_o       (reason_o),
      .reject_err_o   (reject_err_o),
      .pending_o      (pending_o),
      .land_count_o   (land_count_o),
      .landed_o       (landed_o),
      .rejected_o     (rejected_o)
  );

  assign staged_o = staged;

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

  // The reset set is valid, and the active set always is: only validated copies land.
  a_reset_valid :
  assert property (check_cfg(CfgReset) == AX_REASON_NONE);
  a_active_valid :
  assert property (check_cfg(active_o) == AX_REASON_NONE);
  // A valid commit never pends: it lands in its command cycle.
  a_never_pending :
  assert property (!pending_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
