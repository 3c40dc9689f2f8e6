// xtrig_cfg: configuration of the cross-trigger matrix: the common staged/active shadow, with
// the COMMIT validation of the staged copy. Every check uses one set per cycle, so a valid
// commit lands at the end of its own command cycle.

module xtrig_cfg
  import cmn_pkg::*;
  import xtrig_pkg::*;
#(
    parameter int unsigned PORTS     = XT_PORTS,
    parameter int unsigned CHANNELS  = XT_CHANNELS,
    parameter int unsigned EXT_IN    = XT_EXT_IN,
    parameter int unsigned EXT_OUT   = XT_EXT_OUT,
    parameter int unsigned LOG_DEPTH = XT_LOG_DEPTH
) (
    input  logic                          clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          stg_we_i,
    input  xtrig_cfg_t                    stg_cfg_i,
    input  logic                          commit_i,
    input  logic                          cancel_i,
    input  logic                          clear_i,
    output xtrig_cfg_t                    staged_o,
    output xtrig_cfg_t                    active_o,
    output cmn_commit_e                   state_o,
    output logic        [XT_REASON_W-1:0] reason_o,
    output logic                          reject_err_o,
    output logic                          pending_o,
    output logic        [  CMN_EVT_W-1:0] land_count_o,
    output logic                          landed_o,
    output logic                          rejected_o
);

  localparam xtrig_cfg_t CfgReset = xt_cfg_reset(LOG_DEPTH);
  // Channel bits at or above CHANNELS.
  localparam xt_chans_t ChanBad = xt_chans_t'({XT_MAX_CHANNELS{1'b1}} << CHANNELS);

  // -----------------------------------------------------------------------------------------
  // Validation of the staged copy: the lowest failing reason
  // -----------------------------------------------------------------------------------------
  logic                   delay_bad;
  logic                   chan_bad;
  logic                   freeze_bad;
  logic [XT_REASON_W-1:0] reason;

  always_comb begin
    delay_bad = 1'b0;
    chan_bad  = (staged_o.gate & ChanBad) != '0;
    for (int port = 0; port < PORTS; port++) begin
      delay_bad = delay_bad || (staged_o.out_delay[port] > XT_DELAY_W'(XT_DELAY_MAX));
      chan_bad = chan_bad || ((staged_o.in_trig[port] & ChanBad) != '0) ||
          ((staged_o.in_fault[port] & ChanBad) != '0) ||
          ((staged_o.out_map[port] & ChanBad) != '0);
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      chan_bad = chan_bad || ((staged_o.ext_map[ext] & ChanBad) != '0);
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      delay_bad = delay_bad ||
          (staged_o.out_delay[XT_EXT_OUT_BASE+ext] > XT_DELAY_W'(XT_DELAY_MAX));
      chan_bad = chan_bad || ((staged_o.out_map[XT_EXT_OUT_BASE+ext] & ChanBad) != '0);
    end
    freeze_bad = 32'(staged_o.log_freeze) >= LOG_DEPTH;
  end

  always_comb begin
    if (delay_bad) begin
      reason = XT_R_DELAY_RANGE;
    end else if (chan_bad) begin
      reason = XT_R_CHANNEL_RANGE;
    end else if (freeze_bad) begin
      reason = XT_R_LOG_FREEZE_RANGE;
    end else begin
      reason = XT_R_NONE;
    end
  end

  cmn_cfg_shadow #(
      .cfg_t    (xtrig_cfg_t),
      .CFG_RESET(CfgReset),
      .REASON_W (XT_REASON_W)
  ) u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stg_we_i       (stg_we_i),
      .stg_cfg_i      (stg_cfg_i),
      .commit_i       (commit_i),
      .cancel_i       (cancel_i),
      .clear_i        (clear_i),
      .land_en_i      (1'b1),
      .staged_valid_i (reason == XT_R_NONE),
      .staged_reason_i(reason),
      .staged_o       (staged_o),
      .active_o       (active_o),
      .state_o        (state_o),
      .reason_o       (reason_o),
      .reject_err_o   (reject_err_o),
      .pending_o      (pending_o),
      .land_count_o   (land_count_o),
      .landed_o       (landed_o),
      .rejected_o     (rejected_o)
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

  // A valid commit lands in its cycle, so nothing is ever pending; the active copy changes
  // only at a landing and is always a valid set.
  a_never_pending :
  assert property (!pending_o);
  a_active_only_at_land :
  assert property (!landed_o |=> active_o == $past(active_o));
  a_active_valid :
  assert property ((active_o.gate & ChanBad) == '0 && 32'(active_o.log_freeze) < LOG_DEPTH);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
