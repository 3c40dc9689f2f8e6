// cmn_cfg_shadow: staged and active copies of an instrument's one configuration struct.
// COMMIT takes the block's validation of the staged copy; a valid commit lands, every field
// at one edge, at the end of the first cycle with land_en_i, and a rejected one keeps the old
// set. The staged copy is locked while a commit is pending and in the COMMIT cycle.

module cmn_cfg_shadow
  import cmn_pkg::*;
#(
    parameter type cfg_t = logic [7:0],
    parameter cfg_t CFG_RESET = '0,
    parameter int unsigned REASON_W = 4
) (
    input  logic                        clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        stg_we_i,
    input  cfg_t                        stg_cfg_i,
    input  logic                        commit_i,
    input  logic                        cancel_i,
    input  logic                        clear_i,
    input  logic                        land_en_i,
    input  logic                        staged_valid_i,
    input  logic        [ REASON_W-1:0] staged_reason_i,
    output cfg_t                        staged_o,
    output cfg_t                        active_o,
    output cmn_commit_e                 state_o,
    output logic        [ REASON_W-1:0] reason_o,
    output logic                        reject_err_o,
    output logic                        pending_o,
    output logic        [CMN_EVT_W-1:0] land_count_o,
    output logic                        landed_o,
    output logic                        rejected_o
);

  if (REASON_W < 1) begin : gen_bad_reason_w
    $fatal(1, "cmn_cfg_shadow: REASON_W must be at least 1");
  end

  localparam logic [CMN_EVT_W-1:0] LandCountMax = '1;

  cfg_t staged_q;
  cfg_t active_q;
  cmn_commit_e state_q;
  cmn_commit_e state_d;
  logic [REASON_W-1:0] reason_q;
  logic [REASON_W-1:0] reason_d;
  logic pending_q;  // state_q == PENDING, kept apart to keep the landing shallow
  logic pending_d;
  logic reject_err_q;
  logic [CMN_EVT_W-1:0] land_count_q;
  logic [CMN_EVT_W-1:0] land_count_d;

  // Commands act on the state at the start of the cycle: COMMIT only without a pending
  // commit, CANCEL only with one.
  logic commit_act;
  logic cancel_act;
  logic land_ready;
  logic land;
  logic reject;
  logic staged_write;
  cfg_t land_cfg;

  assign commit_act = commit_i && !pending_q;
  assign cancel_act = cancel_i && pending_q;
  assign reject = commit_act && !staged_valid_i;
  // The copy a landing would take is formed from flops and commands; land_en_i only selects
  // it, so the active copy can change only at the end of a land_en_i cycle by construction.
  assign land_ready = (pending_q && !cancel_i) || (commit_act && staged_valid_i);
  assign land_cfg = land_ready ? staged_q : active_q;
  assign land = land_ready && land_en_i;
  assign staged_write = stg_we_i && !pending_q && !commit_i;

  always_comb begin
    state_d   = state_q;
    reason_d  = reason_q;
    pending_d = pending_q;
    if (reject) begin
      state_d  = CMN_COMMIT_REJECTED;
      reason_d = staged_reason_i;
    end else if (land) begin
      state_d   = CMN_COMMIT_LANDED;
      pending_d = 1'b0;
      reason_d  = '0;
    end else if (commit_act) begin
      state_d   = CMN_COMMIT_PENDING;
      reason_d  = '0;
      pending_d = 1'b1;
    end else if (cancel_act) begin
      state_d   = CMN_COMMIT_CANCELLED;
      pending_d = 1'b0;
    end
  end

  // A landing in the cycle of CLEAR counts after the clear.
  assign land_count_d = clear_i ? CMN_EVT_W'(land) :
      (land_count_q == LandCountMax) ? land_count_q : land_count_q + CMN_EVT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q     <= CFG_RESET;
      active_q     <= CFG_RESET;
      state_q      <= CMN_COMMIT_NONE;
      reason_q     <= '0;
      pending_q    <= 1'b0;
      reject_err_q <= 1'b0;
      land_count_q <= '0;
    end else begin
      if (staged_write) begin
        staged_q <= stg_cfg_i;
      end
      if (land_en_i) begin
        active_q <= land_cfg;
      end
      state_q      <= state_d;
      reason_q     <= reason_d;
      pending_q    <= pending_d;
      reject_err_q <= (reject_err_q && !clear_i) || reject;
      if (land || clear_i) begin
        land_count_q <= land_count_d;
      end
    end
  end

  assign staged_o     = staged_q;
  assign active_o     = active_q;
  assign state_o      = state_q;
  assign reason_o     = reason_q;
  assign reject_err_o = reject_err_q;
  assign pending_o    = pending_q;
  assign land_count_o = land_count_q;
  assign landed_o     = land;
  assign rejected_o   = reject;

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

  // The active copy changes only by a landing, and then takes the staged copy as validated.
  a_active_changes_on_land :
  assert property (!land |=> $stable(active_q));
  a_active_takes_staged :
  assert property (land |=> active_q == $past(staged_q));
  a_land_needs_enable :
  assert property (landed_o |-> land_en_i);
  a_land_needs_valid :
  assert property (landed_o |-> (pending_q && !cancel_i) || (commit_act && staged_valid_i));
  a_no_land_on_cancel :
  assert property (cancel_i && pending_q |-> !landed_o);
  a_pending_lands :
  assert property (pending_q && land_en_i && !cancel_i |-> landed_o);
  // The staged copy is locked while pending and in the COMMIT cycle.
  a_staged_locked :
  assert property (pending_q || commit_i |=> $stable(staged_q));
  a_staged_written :
  assert property (staged_write |=> staged_q == $past(stg_cfg_i));
  // Status: the pending flop mirrors the state; a reason is shown exactly while REJECTED.
  a_pending_state :
  assert property (##1 pending_q == (state_q == CMN_COMMIT_PENDING));
  a_reason_iff_rejected :
  assert property (##1 (reason_q != '0) == (state_q == CMN_COMMIT_REJECTED));
  a_reject_status :
  assert property (rejected_o |=> state_q == CMN_COMMIT_REJECTED && reject_err_q);
  a_land_status :
  assert property (landed_o |=> state_q == CMN_COMMIT_LANDED && !pending_q);
  a_land_or_reject :
  assert property (!(landed_o && rejected_o));
  a_reject_has_reason :
  assert property (commit_act && !staged_valid_i |-> staged_reason_i != '0);
  a_valid_has_no_reason :
  assert property (commit_act && staged_valid_i |-> staged_reason_i == '0);
  a_reject_err_sticky :
  assert property (reject_err_q && !clear_i |=> reject_err_q);
  a_land_count_clear :
  assert property (clear_i |=> land_count_q == CMN_EVT_W'($past(landed_o)));
  a_land_count_holds :
  assert property (!clear_i && !landed_o |=> $stable(land_count_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
