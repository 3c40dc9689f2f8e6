// sp_seq_props: the sequencer's side of safe reconfiguration. idle_next is exactly "the next
// state is idle", and the first cycle under a changed active configuration is the idle state.
// Bound into sp_trig_seq; the configuration rule holds where sp_cfg_shadow drives cfg_i.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_seq_props
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned CNT_W       = SP_CNT_W
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input cfg_t                   cfg_i,
    input logic                   eval_i,
    input logic                   fire_o,
    input logic                   idle_next_o,
    // state of the unit
    input logic [ SP_STAGE_W-1:0] stage_q,
    input logic [TRIG_STAGES-1:0] stage_oh_q,
    input logic [      CNT_W-1:0] count_q,
    input logic                   running_q,
    input logic                   leave_q
);

  localparam int unsigned StageCmpW = $bits(cfg_i.stage_count) + 1;

  logic             idle;  // stage 0 with no partial count
  logic [CNT_W-1:0] repeat_eff;  // R = max(repeat_count, 1) of the current stage

  assign idle = (stage_q == '0) && (count_q == '0);

  always_comb begin
    repeat_eff = CNT_W'(1);
    for (int stage_idx = 0; stage_idx < TRIG_STAGES; stage_idx++) begin
      if (32'(stage_q) == stage_idx && cfg_i.stage[stage_idx].repeat_count != '0) begin
        repeat_eff = cfg_i.stage[stage_idx].repeat_count;
      end
    end
  end

  logic past_valid_q;
  logic past_idle_next_q;
  logic [SP_STAGE_W-1:0] past_stage_q;
  cfg_t past_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_idle_next_q <= idle_next_o;
    past_stage_q     <= stage_q;
    past_cfg_q       <= cfg_i;
  end

  // State invariants of the unit (they make the proof inductive and are checked in simulation).
  logic p_stage_in_use;
  logic p_stage_onehot;
  logic p_running_def;
  logic p_count_below_repeat;
  logic p_leave_def;
  logic p_fire_idle;

  assign p_stage_in_use = StageCmpW'(stage_q) < StageCmpW'(cfg_i.stage_count) || stage_q == '0;
  assign p_stage_onehot = stage_oh_q == (TRIG_STAGES'(1) << stage_q);
  assign p_running_def = running_q == !idle;
  assign p_count_below_repeat = count_q < repeat_eff;
  assign p_leave_def = !running_q || (leave_q == (count_q == repeat_eff - CNT_W'(1)));
  assign p_fire_idle = !fire_o || (eval_i && idle_next_o);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (p_stage_in_use);
      assert (p_stage_onehot);
      assert (p_running_def);
      assert (p_count_below_repeat);
      assert (p_leave_def);
      assert (p_fire_idle);
    end
    if (rst_ni && past_valid_q) begin
      // idle_next is exactly "the next state is idle".
      assert (past_idle_next_q == idle);
      // A changed active configuration meets the idle state in its first cycle.
      assert ((cfg_i == past_cfg_q) || (past_idle_next_q && idle && !running_q));
    end
  end
  // Reachability, for the cover run: a commit that lands on the return from stage 2, and a fire
  // by the last stage.
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover ((cfg_i != past_cfg_q) && (32'(past_stage_q) == 2));
      cover (fire_o && (32'(stage_q) == TRIG_STAGES - 1));
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // idle_next against the state it leads to.
  a_seq_idle_next_to_idle :
  assert property (##1 idle_next_o |=> idle);
  a_seq_busy_next_not_idle :
  assert property (##1 !idle_next_o |=> !idle);
  a_seq_cfg_change_idle :
  assert property (##1 !$stable(cfg_i) |-> $past(idle_next_o) && idle && !running_q);
  a_seq_stage_in_use :
  assert property (##1 p_stage_in_use);
  a_seq_stage_onehot :
  assert property (##1 p_stage_onehot);
  a_seq_running_def :
  assert property (##1 p_running_def);
  a_seq_count_below_repeat :
  assert property (##1 p_count_below_repeat);
  a_seq_leave_def :
  assert property (##1 p_leave_def);
  a_seq_fire_idle :
  assert property (p_fire_idle);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
