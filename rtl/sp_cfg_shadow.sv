// sp_cfg_shadow: staged and active copies of the one configuration struct. COMMIT validates the
// staged copy; a valid commit lands, all fields at one edge, at the end of the first cycle whose
// sequencer idle_next is high, so no trigger is evaluated against a mix of old and new settings.
// The staged copy is locked while a commit is pending.

module sp_cfg_shadow
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           stg_we_i,
    input  cfg_t           stg_cfg_i,
    input  logic           commit_i,
    input  logic           cancel_i,
    input  logic           clear_i,
    input  logic           idle_next_i,
    output cfg_t           staged_o,
    output cfg_t           active_o,
    output cfg_t           next_o,
    output commit_status_t status_o,
    output logic           landed_o,
    output logic           rejected_o
);

  // cfg_t is sized by the package; the limits must fit the fields they bound.
  if (TRIG_STAGES != SP_TRIG_STAGES) begin : gen_bad_pkg_stages
    $fatal(
        1,
        "sp_cfg_shadow: TRIG_STAGES must equal SP_TRIG_STAGES of survey_probe_pkg ",
        "(cfg_t holds that many stages): set it in the package"
    );
  end
  if (TRIG_STAGES < 1 || TRIG_STAGES > 15) begin : gen_bad_trig_stages
    $fatal(1, "sp_cfg_shadow: TRIG_STAGES must be 1 to 15 to fit the 4-bit stage_count");
  end
  if (TRACE_DEPTH < 1 || TRACE_DEPTH > 65535) begin : gen_bad_trace_depth
    $fatal(1, "sp_cfg_shadow: TRACE_DEPTH must be 1 to 65535 to fit the 16-bit pre_count");
  end
  if (MAX_GNT_LAT < 1 || MAX_GNT_LAT > 65535) begin : gen_bad_max_gnt_lat
    $fatal(1, "sp_cfg_shadow: MAX_GNT_LAT must be 1 to 65535 to fit the 16-bit gnt_limit");
  end

  localparam cfg_t CfgReset = sp_cfg_default(16'(MAX_GNT_LAT), 17'(TRACE_DEPTH));
  localparam int unsigned StageCountW = $bits(CfgReset.stage_count);
  localparam logic [15:0] PreCountMax = 16'(TRACE_DEPTH);
  // One bit wider than the field, so the bound stays a real compare at TRIG_STAGES = 15.
  localparam logic [StageCountW:0] StagesMax = (StageCountW + 1)'(TRIG_STAGES);
  localparam logic [15:0] GntLimitMax = 16'(MAX_GNT_LAT);
  localparam logic [SP_EVT_W-1:0] LandCountMax = '1;

  // Validation: the lowest failing reason code is reported. Only the bounded fields take part.
  function automatic cfg_reason_e check_cfg(logic [15:0] pre_count,
                                            logic [StageCountW-1:0] stage_count,
                                            logic [15:0] gnt_limit, capture_mode_e capture_mode);
    cfg_reason_e reason;
    if (pre_count > PreCountMax) begin
      reason = REASON_PRE_ABOVE_DEPTH;
    end else if (stage_count == '0) begin
      reason = REASON_STAGES_ZERO;
    end else if ({1'b0, stage_count} > StagesMax) begin
      reason = REASON_STAGES_ABOVE_MAX;
    end else if (gnt_limit == '0) begin
      reason = REASON_GNT_LIMIT_ZERO;
    end else if (gnt_limit > GntLimitMax) begin
      reason = REASON_GNT_LIMIT_ABOVE_MAX;
    end else if (capture_mode == CAPMODE_RSVD) begin
      reason = REASON_CAPTURE_MODE_BAD;
    end else begin
      reason = REASON_NONE;
    end
    return reason;
  endfunction

  cfg_t staged_q;
  cfg_t active_q;
  commit_state_e state_q;
  commit_state_e state_d;
  cfg_reason_e reason_q;
  cfg_reason_e reason_d;
  logic pending_q;  // state_q == COMMIT_PENDING, kept apart to keep the landing shallow
  logic pending_d;
  logic reject_err_q;
  logic [SP_EVT_W-1:0] land_count_q;
  logic [SP_EVT_W-1:0] land_count_d;

  // Commands act on the state at the start of the cycle: COMMIT only without a pending commit,
  // CANCEL only with one.
  cfg_reason_e staged_reason;
  logic staged_valid;
  logic commit_act;
  logic cancel_act;
  logic land_ready;
  logic land;
  logic reject;
  logic staged_write;
  cfg_t land_cfg;

  assign staged_reason = check_cfg(
      staged_q.pre_count, staged_q.stage_count, staged_q.gnt_limit, staged_q.capture_mode
  );
  assign staged_valid = staged_reason == REASON_NONE;
  assign commit_act = commit_i && !pending_q;
  assign cancel_act = cancel_i && pending_q;
  assign reject = commit_act && !staged_valid;
  // idle_next is the latest input of the E stage (it follows the fault vector through the
  // comparators), and everything else is known from flops and commands early in the cycle. So
  // the copy that would be active after an idle_next cycle is formed first, and idle_next alone
  // selects it: one mux behind idle_next into the active copy and into next_o, and the active
  // copy can change only at the end of an idle_next cycle by construction.
  assign land_ready = (pending_q && !cancel_i) || (commit_act && staged_valid);
  assign land_cfg = land_ready ? staged_q : active_q;
  assign land = land_ready && idle_next_i;
  // The lock covers the COMMIT cycle too, whatever its outcome, so the copy that lands is the
  // copy validated.
  assign staged_write = stg_we_i && !pending_q && !commit_i;

  always_comb begin
    state_d   = state_q;
    reason_d  = reason_q;
    pending_d = pending_q;
    if (reject) begin
      state_d  = COMMIT_REJECTED;
      reason_d = staged_reason;
    end else if (land) begin
      state_d   = COMMIT_LANDED;
      pending_d = 1'b0;
      if (commit_act) begin
        reason_d = REASON_NONE;
      end
    end else if (commit_act) begin
      state_d   = COMMIT_PENDING;
      reason_d  = REASON_NONE;
      pending_d = 1'b1;
    end else if (cancel_act) begin
      state_d   = COMMIT_CANCELLED;
      pending_d = 1'b0;
    end
  end

  // A landing in the cycle of CLEAR counts after the clear: no event is lost. The increment is
  // formed from the flops alone and the landing only enables the update, so no adder sits
  // behind idle_next.
  logic land_count_en;

  assign land_count_en = land || clear_i;
  assign land_count_d = clear_i ? SP_EVT_W'(land) :
      (land_count_q == LandCountMax) ? land_count_q : land_count_q + SP_EVT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q     <= CfgReset;
      active_q     <= CfgReset;
      state_q      <= COMMIT_NONE;
      reason_q     <= REASON_NONE;
      pending_q    <= 1'b0;
      reject_err_q <= 1'b0;
      land_count_q <= '0;
    end else begin
      if (staged_write) begin
        staged_q <= stg_cfg_i;
      end
      if (idle_next_i) begin
        active_q <= land_cfg;
      end
      state_q      <= state_d;
      reason_q     <= reason_d;
      pending_q    <= pending_d;
      reject_err_q <= (reject_err_q && !clear_i) || reject;
      if (land_count_en) begin
        land_count_q <= land_count_d;
      end
    end
  end

  assign staged_o            = staged_q;
  assign active_o            = active_q;
  assign next_o              = idle_next_i ? land_cfg : active_q;
  assign landed_o            = land;
  assign rejected_o          = reject;
  assign status_o.state      = state_q;
  assign status_o.reason     = reason_q;
  assign status_o.reject_err = reject_err_q;
  assign status_o.pending    = pending_q;
  assign status_o.land_count = land_count_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // State invariants are checked from the second edge of each attempt ("##1"): random initial
  // state can meet a clock edge at time zero, before the bench has driven the reset.

  // Safe reconfiguration: the active copy changes only at the end of an idle_next cycle, and
  // only by a landing, which takes the staged copy as validated.
  a_active_after_idle_next :
  assert property (!idle_next_i |=> $stable(active_q));
  a_active_changes_on_land :
  assert property (!land |=> $stable(active_q));
  a_active_takes_staged :
  assert property (land |=> active_q == $past(staged_q));
  a_land_needs_idle_next :
  assert property (landed_o |-> idle_next_i);
  // No landing without a pending commit or a valid COMMIT in this cycle; none in a CANCEL cycle.
  a_land_needs_pending :
  assert property (landed_o |-> (pending_q && !cancel_i) || (commit_act && staged_valid));
  a_no_land_while_not_pending :
  assert property (!pending_q && !commit_i |-> !landed_o);
  a_no_land_on_cancel :
  assert property (cancel_i && pending_q |-> !landed_o);
  // A pending commit lands at the first idle_next, so pending never survives one.
  a_pending_lands_at_idle :
  assert property (pending_q && idle_next_i && !cancel_i |-> landed_o);
  // The staged copy is locked while pending and in the COMMIT cycle.
  a_staged_locked :
  assert property (pending_q || commit_i |=> $stable(staged_q));
  a_staged_written :
  assert property (stg_we_i && !pending_q && !commit_i |=> staged_q == $past(stg_cfg_i));
  // Only validated copies become active.
  a_active_valid :
  assert property (##1 check_cfg(
      active_q.pre_count, active_q.stage_count, active_q.gnt_limit, active_q.capture_mode
  ) == REASON_NONE);
  a_pending_valid :
  assert property (##1 pending_q |-> staged_valid);
  // Commit status: the pending flop mirrors the state; a reason is shown exactly while the
  // state is REJECTED; each event leaves its state.
  a_pending_state :
  assert property (##1 pending_q == (state_q == COMMIT_PENDING));
  a_reason_iff_rejected :
  assert property (##1 (reason_q != REASON_NONE) == (state_q == COMMIT_REJECTED));
  a_reject_status :
  assert property (rejected_o |=> state_q == COMMIT_REJECTED && reject_err_q);
  a_reject_reason :
  assert property (rejected_o |=> reason_q == $past(staged_reason));
  a_land_status :
  assert property (landed_o |=> state_q == COMMIT_LANDED && !pending_q);
  a_cancel_status :
  assert property (cancel_i && pending_q |=> state_q == COMMIT_CANCELLED && !pending_q);
  a_commit_while_pending_noop :
  assert property (commit_i && pending_q && !cancel_i && !idle_next_i |=>
                   state_q == COMMIT_PENDING && reason_q == REASON_NONE);
  a_land_or_reject :
  assert property (!(landed_o && rejected_o));
  // The reject error is sticky until CLEAR; the landed count clears with CLEAR, a landing in
  // its cycle counts, and it saturates.
  a_reject_err_sticky :
  assert property (reject_err_q && !clear_i |=> reject_err_q);
  a_land_count_clear :
  assert property (clear_i |=> land_count_q == SP_EVT_W'($past(landed_o)));
  a_land_count_holds :
  assert property (!clear_i && !landed_o |=> $stable(land_count_q));
  logic [SP_EVT_W-1:0] land_count_inc;
  logic                land_count_step;
  assign land_count_inc  = land_count_q + SP_EVT_W'(1);
  assign land_count_step = !clear_i && landed_o && (land_count_q != LandCountMax);
  a_land_count_steps :
  assert property (land_count_step |=> land_count_q == $past(land_count_inc));
  a_land_count_saturates :
  assert property (!clear_i && (land_count_q == LandCountMax) |=> land_count_q == LandCountMax);
  // The next-cycle copy is the active copy outside a landing cycle, the staged one in it.
  a_next_is_active :
  assert property (!landed_o |-> next_o == active_q);
  a_next_is_staged :
  assert property (landed_o |-> next_o == staged_q);
  // next_o is the configuration of the next cycle, and it differs from the active copy only in
  // an idle_next cycle: the contract every unit relies on, checked here where both copies are
  // visible, since no unit reads next_o.
  a_next_is_next :
  assert property (1'b1 |=> active_q == $past(next_o));
  a_next_only_idle :
  assert property (!idle_next_i |-> next_o == active_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
