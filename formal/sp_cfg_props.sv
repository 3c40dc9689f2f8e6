// sp_cfg_props: safe-reconfiguration properties of sp_cfg_shadow, against a reference shadow
// kept here from the commands alone. Bound into the unit; immediate assertions for the proof
// (FORMAL), the same properties as concurrent assertions in simulation.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_cfg_props
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           stg_we_i,
    input cfg_t           stg_cfg_i,
    input logic           commit_i,
    input logic           cancel_i,
    input logic           idle_next_i,
    input cfg_t           staged_o,
    input cfg_t           active_o,
    input commit_status_t status_o,
    input logic           landed_o
);

  localparam cfg_t CfgReset = sp_cfg_default(16'(MAX_GNT_LAT), 17'(TRACE_DEPTH));

  // The commit rules of the specification, written out field by field.
  function automatic logic cfg_ok(cfg_t cfg);
    return (32'(cfg.pre_count) <= TRACE_DEPTH) && (cfg.stage_count != '0)
        && (32'(cfg.stage_count) <= TRIG_STAGES) && (cfg.gnt_limit != '0)
        && (32'(cfg.gnt_limit) <= MAX_GNT_LAT) && (cfg.capture_mode != CAPMODE_RSVD);
  endfunction

  // Reference shadow: a pending flag, the staged and the active copy.
  logic ref_pending_q;
  logic ref_land;
  logic ref_accept;  // a COMMIT that finds no pending commit and a valid staged copy
  cfg_t ref_staged_q;
  cfg_t ref_active_q;

  assign ref_accept = commit_i && !ref_pending_q && cfg_ok(ref_staged_q);
  assign ref_land   = idle_next_i && ((ref_pending_q && !cancel_i) || ref_accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q <= 1'b0;
      ref_staged_q  <= CfgReset;
      ref_active_q  <= CfgReset;
    end else begin
      if (ref_land) begin
        ref_pending_q <= 1'b0;
        ref_active_q  <= ref_staged_q;
      end else if (ref_pending_q && cancel_i) begin
        ref_pending_q <= 1'b0;
      end else if (ref_accept) begin
        ref_pending_q <= 1'b1;
      end
      if (stg_we_i && !ref_pending_q && !commit_i) begin
        ref_staged_q <= stg_cfg_i;
      end
    end
  end

  // One-cycle history for the immediate forms of the temporal properties.
  logic past_valid_q;
  logic past_idle_next_q;
  logic past_land_q;
  logic past_locked_q;
  cfg_t past_active_q;
  cfg_t past_staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_idle_next_q <= idle_next_i;
    past_land_q      <= landed_o;
    past_locked_q    <= status_o.pending || commit_i;
    past_active_q    <= active_o;
    past_staged_q    <= staged_o;
  end

  // Properties that need no history.
  logic p_land_at_idle;  // a pending commit lands at the first idle_next
  logic p_land_needs_idle;  // a landing needs idle_next
  logic p_active_valid;  // only a validated copy is active
  logic p_pending_valid;  // the copy waiting to land is a validated one
  logic p_ref_pending;
  logic p_ref_land;
  logic p_ref_staged;
  logic p_ref_active;

  assign p_land_at_idle = !(status_o.pending && idle_next_i && !cancel_i) || landed_o;
  assign p_land_needs_idle = !landed_o || idle_next_i;
  assign p_active_valid = cfg_ok(active_o);
  assign p_pending_valid = !status_o.pending || cfg_ok(staged_o);
  assign p_ref_pending = status_o.pending == ref_pending_q;
  assign p_ref_land = landed_o == ref_land;
  assign p_ref_staged = staged_o == ref_staged_q;
  assign p_ref_active = active_o == ref_active_q;

`ifdef FORMAL
  // The proof starts in reset.
  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (p_land_at_idle);
      assert (p_land_needs_idle);
      assert (p_active_valid);
      assert (p_pending_valid);
      assert (p_ref_pending);
      assert (p_ref_land);
      assert (p_ref_staged);
      assert (p_ref_active);
    end
    if (rst_ni && past_valid_q) begin
      // The active copy changes only at the end of an idle_next cycle, and then to the staged
      // copy of that cycle.
      assert (past_idle_next_q || (active_o == past_active_q));
      assert (!past_land_q || (active_o == past_staged_q));
      assert (past_land_q || (active_o == past_active_q));
      // The staged copy is locked while a commit is pending and in the COMMIT cycle.
      assert (!past_locked_q || (staged_o == past_staged_q));
    end
  end
  // Reachability, for the cover run: a landing after a wait, a staged write refused by the lock.
  always_comb begin
    if (rst_ni) begin
      cover (landed_o && status_o.pending);
      cover (stg_we_i && status_o.pending);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // The landing rules, cycle by cycle.
  a_cfg_active_after_idle_next :
  assert property (!idle_next_i |=> $stable(active_o));
  a_cfg_active_takes_staged :
  assert property (landed_o |=> active_o == $past(staged_o));
  a_cfg_active_only_on_land :
  assert property (!landed_o |=> $stable(active_o));
  a_cfg_staged_locked :
  assert property (status_o.pending || commit_i |=> $stable(staged_o));
  a_cfg_land_at_idle :
  assert property (status_o.pending && idle_next_i && !cancel_i |-> landed_o);
  a_cfg_land_needs_idle :
  assert property (landed_o |-> idle_next_i);
  // Random initial state may meet the first edge before the bench drives the reset: state
  // invariants are checked from the second edge of each attempt on.
  a_cfg_active_valid :
  assert property (##1 p_active_valid);
  a_cfg_pending_valid :
  assert property (##1 p_pending_valid);
  a_cfg_ref_pending :
  assert property (##1 p_ref_pending);
  a_cfg_ref_land :
  assert property (##1 p_ref_land);
  a_cfg_ref_staged :
  assert property (##1 p_ref_staged);
  a_cfg_ref_active :
  assert property (##1 p_ref_active);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
