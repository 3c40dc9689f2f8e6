// tcomp_cfg: configuration of the trace compressor on the common shadow. Validates the staged
// copy (sync spacing and post-trigger count ranges); a valid COMMIT lands in its command
// cycle, since the coding reads each setting only at the cycle that uses it.

module tcomp_cfg
  import cmn_pkg::*;
  import tcomp_pkg::*;
  import tcomp_reg_pkg::*;
#(
    parameter int unsigned RING_WORDS = 1024,
    parameter int unsigned SYNC_MIN   = 64,
    parameter int unsigned SYNC_MAX   = 512
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        stg_we_i,
    input  tc_cfg_t                     stg_cfg_i,
    input  logic                        commit_i,
    input  logic                        cancel_i,
    input  logic                        clear_i,
    output tc_cfg_t                     staged_o,
    output tc_cfg_t                     active_o,
    output cmn_commit_e                 state_o,
    output logic        [ REASON_W-1:0] reason_o,
    output logic                        reject_err_o,
    output logic                        pending_o,
    output logic        [CMN_EVT_W-1:0] land_count_o,
    output logic                        landed_o,
    output logic                        rejected_o
);

  if (SYNC_MIN < 1 || SYNC_MIN > SYNC_MAX || SYNC_MAX > 65535) begin : gen_bad_sync
    $fatal(1, "tcomp_cfg: SYNC_MIN must be 1 to SYNC_MAX, SYNC_MAX at most 65535");
  end

  function automatic tc_cfg_t cfg_reset();
    tc_cfg_t cfg;
    cfg = '0;
    cfg.sync_words = 16'(SYNC_MIN);
    cfg.post_count = 2 * RING_WORDS;
    cfg.trig_in_en = 1'b1;
    cfg.fault_en = '1;
    return cfg;
  endfunction

  localparam tc_cfg_t CfgReset = cfg_reset();

  // Lowest failing reason code of a configuration, REASON_NONE when valid. The enables have
  // no illegal values.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [REASON_W-1:0] check_cfg(tc_cfg_t cfg);
    logic [REASON_W-1:0] reason;
    reason = REASON_NONE;
    if (cfg.post_count > TC_POST_MAX) begin
      reason = REASON_POST_ABOVE_MAX;
    end
    if (cfg.sync_words > 16'(SYNC_MAX)) begin
      reason = REASON_SYNC_ABOVE_MAX;
    end
    if (cfg.sync_words < 16'(SYNC_MIN)) begin
      reason = REASON_SYNC_BELOW_MIN;
    end
    return reason;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic    [REASON_W-1:0] staged_reason;
  tc_cfg_t                staged;

  assign staged_reason = check_cfg(staged);

  cmn_cfg_shadow #(
      .cfg_t    (tc_cfg_t),
      .CFG_RESET(CfgReset),
      .REASON_W (REASON_W)
  ) u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stg_we_i       (stg_we_i),
      .stg_cfg_i      (stg_cfg_i),
      .commit_i       (commit_i),
      .cancel_i       (cancel_i),
      .clear_i        (clear_i),
      .land_en_i      (1'b1),
      .staged_valid_i (staged_reason == REASON_NONE),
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
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The reset set is valid, only valid sets become active, and commits never wait.
  a_reset_valid :
  assert property (check_cfg(CfgReset) == REASON_NONE);
  a_active_valid :
  assert property (##1 check_cfg(active_o) == REASON_NONE);
  a_never_pending :
  assert property (##1 !pending_o);
  a_commit_decided :
  assert property (commit_i |-> landed_o || rejected_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
