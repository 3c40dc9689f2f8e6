// sp_trig_seq: multi-stage trigger sequencer. All stage comparators run in parallel and the
// current stage's match is selected one-hot; the repeat and timeout terminal conditions sit in
// flops computed a cycle early from the next state and the next cycle's configuration, so a
// stage advance is a match ANDed with a flag. Drives fire, the trig_o flop and idle_next.

module sp_trig_seq
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned CNT_W       = SP_CNT_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cfg_t                            cfg_i,
    input  cfg_t                            cfg_next_i,
    input  tap_t                            tap_i,
    input  logic        [SP_NUM_FAULTS-1:0] fault_i,
    input  logic                            eval_i,
    input  logic                            sw_trig_i,
    input  logic                            arm_i,
    input  logic                            clear_i,
    input  logic        [      SP_TS_W-1:0] ts_i,
    output logic                            fire_o,
    output logic                            trig_o,
    output logic                            idle_next_o,
    output seq_status_t                     status_o
);

  // cfg_t is sized by the package, so the parameters must agree with it.
  if (TRIG_STAGES != SP_TRIG_STAGES) begin : gen_bad_trig_stages
    $error("sp_trig_seq: TRIG_STAGES must equal survey_probe_pkg::SP_TRIG_STAGES");
  end
  if (CNT_W != SP_CNT_W) begin : gen_bad_cnt_w
    $error("sp_trig_seq: CNT_W must equal survey_probe_pkg::SP_CNT_W");
  end

  localparam int unsigned StageW = SP_STAGE_W;
  localparam int unsigned StageCountW = $bits(cfg_i.stage_count);
  localparam logic [SP_EVT_W-1:0] TrigCountMax = '1;
  // Both configuration copies reset to the package default; its stage 0 sets the reset flag.
  localparam cfg_t CfgReset = sp_cfg_default(16'(SP_MAX_GNT_LAT), 17'(SP_TRACE_DEPTH));
  localparam logic LeaveReset = CfgReset.stage[0].repeat_count[CNT_W-1:1] == '0;

  // ---------------------------------------------------------------------------------------------
  // State: stage (binary for status and compares, one-hot for selects), repeat count, timer,
  // and the flags precomputed for the current state.
  // ---------------------------------------------------------------------------------------------
  logic [     StageW-1:0] stage_q;
  logic [     StageW-1:0] stage_d;
  logic [TRIG_STAGES-1:0] stage_oh_q;
  logic [TRIG_STAGES-1:0] stage_oh_d;
  logic [      CNT_W-1:0] count_q;
  logic [      CNT_W-1:0] count_d;
  logic [      CNT_W-1:0] timer_q;
  logic [      CNT_W-1:0] timer_d;
  logic                   running_q;  // stage > 0 or a partial count: the timer runs
  logic                   leave_q;  // count == R-1: the next match leaves the stage
  logic                   leave_d;
  logic                   timeout_q;  // T != 0 and timer == T-1: this running cycle times out
  logic                   timeout_d;

  // ---------------------------------------------------------------------------------------------
  // Comparators, all stages in parallel, and per-stage facts taken from the flops of the active
  // configuration; none of them waits for a match.
  // ---------------------------------------------------------------------------------------------
  logic [TRIG_STAGES-1:0] match_vec;
  logic [TRIG_STAGES-1:0] consec_vec;
  logic [TRIG_STAGES-1:0] rep_le1_vec;  // repeat_count <= 1: R == 1
  logic [TRIG_STAGES-1:0] tmo_eq1_vec;  // timeout == 1
  logic [TRIG_STAGES-1:0] stage_next_oh;  // one-hot of stage + 1

  for (genvar stage_idx = 0; stage_idx < TRIG_STAGES; stage_idx++) begin : gen_stage
    sp_trig_cmp u_cmp (
        .stage_cfg_i(cfg_i.stage[stage_idx]),
        .tap_i      (tap_i),
        .fault_i    (fault_i),
        .match_o    (match_vec[stage_idx])
    );
    assign consec_vec[stage_idx]  = cfg_i.stage[stage_idx].consecutive;
    assign rep_le1_vec[stage_idx] = cfg_i.stage[stage_idx].repeat_count[CNT_W-1:1] == '0;
    assign tmo_eq1_vec[stage_idx] = cfg_i.stage[stage_idx].timeout == CNT_W'(1);
  end

  assign stage_next_oh = stage_oh_q << 1;

  // One-hot selects of the current stage's match and fields.
  logic             match_cur;
  logic             consec_cur;
  logic             rep_le1_cur;
  logic             tmo_eq1_cur;
  logic             rep_le1_adv;
  logic             tmo_eq1_adv;
  logic [CNT_W-1:0] repeat_cur;
  logic [CNT_W-1:0] timeout_cur;

  assign match_cur   = |(match_vec & stage_oh_q);
  assign consec_cur  = |(consec_vec & stage_oh_q);
  assign rep_le1_cur = |(rep_le1_vec & stage_oh_q);
  assign tmo_eq1_cur = |(tmo_eq1_vec & stage_oh_q);
  assign rep_le1_adv = |(rep_le1_vec & stage_next_oh);
  assign tmo_eq1_adv = |(tmo_eq1_vec & stage_next_oh);

  always_comb begin
    repeat_cur  = '0;
    timeout_cur = '0;
    for (int stage_idx = 0; stage_idx < TRIG_STAGES; stage_idx++) begin
      if (stage_oh_q[stage_idx]) begin
        repeat_cur  = repeat_cur | cfg_i.stage[stage_idx].repeat_count;
        timeout_cur = timeout_cur | cfg_i.stage[stage_idx].timeout;
      end
    end
  end

  // The current stage is the last one in use (s == S-1).
  logic last_cur;
  assign last_cur = StageCountW'(stage_q) == cfg_i.stage_count - StageCountW'(1);

  // Flags for a stay in the stage, from the flops: count+1 == R-1 and timer+1 == T-1.
  logic [CNT_W:0] count_plus2;
  logic [CNT_W:0] timer_plus2;
  logic           leave_inc;
  logic           timeout_inc;

  assign count_plus2 = {1'b0, count_q} + (CNT_W + 1)'(2);
  assign timer_plus2 = {1'b0, timer_q} + (CNT_W + 1)'(2);
  assign leave_inc   = count_plus2 == {1'b0, repeat_cur};
  assign timeout_inc = timer_plus2 == {1'b0, timeout_cur};

  // Flag of the idle state under the configuration of the next cycle: the one that lands when
  // this cycle is a landing cycle. It is the only value that waits for the landing decision.
  logic rep_le1_idle;
  assign rep_le1_idle = cfg_next_i.stage[0].repeat_count[CNT_W-1:1] == '0;

  // ---------------------------------------------------------------------------------------------
  // Cycle update (doc: sequencer state and cycle update). The decision uses only the selected
  // match, the flag flops and command inputs; the candidate values are ready before the match.
  // ---------------------------------------------------------------------------------------------
  logic leave_hit;
  logic go_idle;
  logic advance;
  logic fire;

  assign leave_hit = match_cur && leave_q;

  always_comb begin
    go_idle = 1'b0;
    advance = 1'b0;
    fire    = 1'b0;
    if (!eval_i) begin
      go_idle = 1'b1;
    end else if (sw_trig_i) begin
      go_idle = 1'b1;
      fire    = 1'b1;
    end else if (leave_hit) begin
      if (last_cur) begin
        go_idle = 1'b1;
        fire    = 1'b1;
      end else begin
        advance = 1'b1;
      end
    end else if (running_q && timeout_q) begin
      go_idle = 1'b1;
    end else if (stage_oh_q[0] && !match_cur && (consec_cur || !running_q)) begin
      // Stage 0 whose count stays or drops to zero is idle.
      go_idle = 1'b1;
    end
  end

  always_comb begin
    if (go_idle) begin
      stage_d    = '0;
      stage_oh_d = TRIG_STAGES'(1);
      count_d    = '0;
      timer_d    = '0;
      leave_d    = rep_le1_idle;
      timeout_d  = 1'b0;  // the idle state runs no timer, so its flag is never used
    end else if (advance) begin
      stage_d    = stage_q + StageW'(1);
      stage_oh_d = stage_next_oh;
      count_d    = '0;
      timer_d    = '0;
      leave_d    = rep_le1_adv;
      timeout_d  = tmo_eq1_adv;
    end else begin
      stage_d    = stage_q;
      stage_oh_d = stage_oh_q;
      if (match_cur) begin
        count_d = count_q + CNT_W'(1);
        leave_d = leave_inc;
      end else if (consec_cur) begin
        count_d = '0;
        leave_d = rep_le1_cur;
      end else begin
        count_d = count_q;
        leave_d = leave_q;
      end
      if (running_q) begin
        timer_d   = timer_q + CNT_W'(1);
        timeout_d = timeout_inc;
      end else begin
        timer_d   = '0;
        timeout_d = tmo_eq1_cur;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q    <= '0;
      stage_oh_q <= TRIG_STAGES'(1);
      count_q    <= '0;
      timer_q    <= '0;
      running_q  <= 1'b0;
      leave_q    <= LeaveReset;
      timeout_q  <= 1'b0;
    end else begin
      stage_q    <= stage_d;
      stage_oh_q <= stage_oh_d;
      count_q    <= count_d;
      timer_q    <= timer_d;
      running_q  <= !go_idle;
      leave_q    <= leave_d;
      timeout_q  <= timeout_d;
    end
  end

  assign fire_o      = fire;
  assign idle_next_o = go_idle;

  // ---------------------------------------------------------------------------------------------
  // Fire outputs: trig_o pulse, saturating trigger count, timestamp of the last fire.
  // ---------------------------------------------------------------------------------------------
  logic                trig_q;
  logic [SP_EVT_W-1:0] trig_count_q;
  logic [SP_EVT_W-1:0] trig_count_d;
  logic [ SP_TS_W-1:0] trig_ts_q;

  // A fire in the cycle of ARM or CLEAR counts after the clear: no fire is lost. The increment
  // is formed from the flops alone and the fire only enables the update.
  logic                trig_count_clr;
  logic                trig_count_en;

  assign trig_count_clr = arm_i || clear_i;
  assign trig_count_en = fire || trig_count_clr;
  assign trig_count_d = trig_count_clr ? SP_EVT_W'(fire) :
      (trig_count_q == TrigCountMax) ? trig_count_q : trig_count_q + SP_EVT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q       <= 1'b0;
      trig_count_q <= '0;
      trig_ts_q    <= '0;
    end else begin
      trig_q <= fire;
      if (trig_count_en) begin
        trig_count_q <= trig_count_d;
      end
      if (fire) begin
        trig_ts_q <= ts_i;
      end
    end
  end

  assign trig_o              = trig_q;
  assign status_o.stage      = stage_q;
  assign status_o.trig_count = trig_count_q;
  assign status_o.trig_ts    = trig_ts_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // State invariants are checked from the second edge of each attempt ("##1"): random initial
  // state can meet a clock edge at time zero, before the bench has driven the reset.

  logic [CNT_W-1:0] repeat_eff;  // R = max(repeat_count, 1) of the current stage
  assign repeat_eff = (repeat_cur == '0) ? CNT_W'(1) : repeat_cur;

  // The stage stays among those in use while armed.
  a_stage_in_use :
  assert property (##1 eval_i |-> StageCountW'(stage_q) < cfg_i.stage_count);
  // The one-hot stage and the binary stage agree.
  a_stage_onehot :
  assert property (##1 stage_oh_q == (TRIG_STAGES'(1) << stage_q));
  // The running flop is the complement of idle (stage 0, no partial count); idle has no timer.
  a_running_def :
  assert property (##1 running_q == ((stage_q != '0) || (count_q != '0)));
  a_idle_timer_zero :
  assert property (##1 !running_q |-> timer_q == '0);
  // Precomputed flags equal their definitions under the configuration now active.
  a_leave_flag :
  assert property (##1 leave_q == (count_q == repeat_eff - CNT_W'(1)));
  a_timeout_flag :
  assert property (##1 running_q |->
                   timeout_q == ((timeout_cur != '0) && (timer_q == timeout_cur - CNT_W'(1))));
  // The count stays below R, the timer below a nonzero timeout.
  a_count_below_repeat :
  assert property (##1 count_q < repeat_eff);
  a_timer_below_timeout :
  assert property (##1 (timeout_cur != '0) |-> timer_q < timeout_cur);
  // The configuration can change only into the idle state, so only an idle_next cycle may
  // present a different next configuration.
  a_cfg_next_only_idle :
  assert property (!go_idle |-> cfg_next_i == cfg_i);
  // Fire needs evaluation; a fire and a stage advance both return to or leave through the flags.
  a_fire_needs_eval :
  assert property (fire_o |-> eval_i);
  a_fire_goes_idle :
  assert property (fire_o |-> idle_next_o);
  a_not_eval_idle :
  assert property (!eval_i |-> idle_next_o && !fire_o);
  a_advance_one_stage :
  assert property (advance |=> stage_q == $past(stage_q) + StageW'(1));
  // trig_o shows the fire of the previous cycle.
  a_trig_after_fire :
  assert property (fire_o |=> trig_o);
  a_no_trig_without_fire :
  assert property (!fire_o |=> !trig_o);
  // The trigger count moves by at most one and saturates.
  a_count_saturates :
  assert property ((trig_count_q == TrigCountMax) && !arm_i && !clear_i |=>
                   trig_count_q == TrigCountMax);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
