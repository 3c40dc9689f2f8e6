// ddr3_cfg: configuration of the DDR3 command-timing checker on the common shadow. Validates
// the staged copy against the standard's encodings, nCK floors and relations, registered with
// each staged write so that COMMIT decides from a flop; a valid COMMIT lands in its command
// cycle, since the rules use limits only as thresholds.

module ddr3_cfg
  import cmn_pkg::*;
  import ddr3_pkg::*;
  import ddr3_reg_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = DT_HIST_DEPTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        stg_we_i,
    input  ddr3_cfg_t                   stg_cfg_i,
    input  logic                        commit_i,
    input  logic                        cancel_i,
    input  logic                        clear_i,
    output ddr3_cfg_t                   staged_o,
    output ddr3_cfg_t                   active_o,
    output cmn_commit_e                 state_o,
    output logic        [ REASON_W-1:0] reason_o,
    output logic                        reject_err_o,
    output logic                        pending_o,
    output logic        [CMN_EVT_W-1:0] land_count_o,
    output logic                        landed_o,
    output logic                        rejected_o
);

  if (HIST_DEPTH < 2 || HIST_DEPTH > 65536) begin : gen_bad_depth
    $fatal(1, "ddr3_cfg: HIST_DEPTH must be 2 to 65536 for the 16-bit freeze count");
  end

  localparam ddr3_cfg_t CfgReset = ddr3_cfg_reset(HIST_DEPTH);
  localparam logic [15:0] FreezeMax = 16'(HIST_DEPTH - 1);

  // Write recovery values MR0 can encode.
  function automatic logic nwr_ok(logic [4:0] nwr);
    return nwr inside {5'd5, 5'd6, 5'd7, 5'd8, 5'd10, 5'd12, 5'd14, 5'd16};
  endfunction

  // A CL and CWL pair of one of the standard's speed bins.
  function automatic logic cl_cwl_ok(logic [4:0] cl, logic [4:0] cwl);
    logic pair_ok;
    pair_ok = 1'b0;
    for (int idx = 0; idx < DDR3_NUM_CWL; idx++) begin
      if ((cwl == 5'(CWL_MIN + idx)) && (cl >= 5'(CWL_CL_MIN[idx])) &&
          (cl <= 5'(CWL_CL_MAX[idx]))) begin
        pair_ok = 1'b1;
      end
    end
    return pair_ok;
  endfunction

  // Lowest failing reason code of a configuration, REASON_NONE when valid. Checked from the
  // highest code down, so that the lowest failing one is left.
  function automatic logic [REASON_W-1:0] check_cfg(ddr3_cfg_t cfg);
    logic [REASON_W-1:0] reason;
    reason = REASON_NONE;
    if (cfg.t_faw < cfg.t_rrd) begin
      reason = REASON_FAW_BELOW_RRD;
    end
    if (cfg.t_xs <= cfg.t_rfc) begin
      reason = REASON_XS_NOT_ABOVE_RFC;
    end
    if ((DT_LIM_W + 1)'(cfg.t_rc) < (DT_LIM_W + 1)'(cfg.t_ras) + (DT_LIM_W + 1)'(cfg.t_rp)) begin
      reason = REASON_RC_BELOW_RAS_RP;
    end
    if (!cl_cwl_ok(cfg.cl, cfg.cwl)) begin
      reason = REASON_CL_CWL_PAIR_BAD;
    end
    for (int pos = DDR3_NUM_FLOORS - 1; pos >= 0; pos--) begin
      if (ddr3_cfg_limit(cfg, DDR3_FLOOR_IDX[pos]) < 16'(DDR3_FLOOR_NCK[pos])) begin
        reason = REASON_FLOOR0 + REASON_W'(pos);
      end
    end
    if (cfg.t_refi <= DT_REFI_W'(cfg.t_rfc)) begin
      reason = REASON_REFI_BELOW_RFC;
    end
    for (int idx = DDR3_NUM_LIMITS - 1; idx >= 0; idx--) begin
      if (ddr3_cfg_limit(cfg, idx) == '0) begin
        reason = REASON_LIMIT0_ZERO + REASON_W'(idx);
      end
    end
    if (!nwr_ok(cfg.nwr)) begin
      reason = REASON_NWR_BAD;
    end
    if (cfg.al_mode == 2'd3) begin
      reason = REASON_AL_BAD;
    end
    if (cfg.cwl < 5'(CWL_MIN) || cfg.cwl > 5'(CWL_MAX)) begin
      reason = REASON_CWL_BAD;
    end
    if (cfg.cl < 5'(CL_MIN) || cfg.cl > 5'(CL_MAX)) begin
      reason = REASON_CL_BAD;
    end
    if (cfg.bl_mode == BLMODE_RSVD) begin
      reason = REASON_BL_MODE_BAD;
    end
    if (cfg.freeze_count > FreezeMax) begin
      reason = REASON_FREEZE_ABOVE_DEPTH;
    end
    return reason;
  endfunction

  // The reason code of the staged copy, registered with every write the shadow accepts (its
  // own write condition), so that the COMMIT's landing decision starts from a flop.
  logic      [REASON_W-1:0] staged_reason_q;
  logic                     staged_write;
  ddr3_cfg_t                staged;

  assign staged_write = stg_we_i && !pending_o && !commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_reason_q <= REASON_NONE;
    end else if (staged_write) begin
      staged_reason_q <= check_cfg(stg_cfg_i);
    end
  end

  cmn_cfg_shadow #(
      .cfg_t    (ddr3_cfg_t),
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
      .staged_valid_i (staged_reason_q == REASON_NONE),
      .staged_reason_i(staged_reason_q),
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

  // The reset set is valid, only valid sets become active, and commits never wait.
  a_reset_valid :
  assert property (check_cfg(CfgReset) == REASON_NONE);
  // The registered reason is always that of the staged copy.
  a_reason_of_staged :
  assert property (staged_reason_q == check_cfg(staged));
  a_active_valid :
  assert property (##1 check_cfg(active_o) == REASON_NONE);
  a_never_pending :
  assert property (##1 !pending_o);
  a_commit_decided :
  assert property (commit_i |-> landed_o || rejected_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
