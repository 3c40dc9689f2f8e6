// sp_trig_seq: multi-stage trigger sequencer. All stage comparators run in parallel and the
// current stage's match is selected one-hot; the repeat and timeout terminal conditions sit in
// flops computed a cycle early, so a stage advance is a match ANDed with a flag, and the fire
// and idle_next are each one mux behind the match. Drives fire, the trig_o flop and idle_next.

module sp_trig_seq
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned CNT_W       = SP_CNT_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cfg_t                            cfg_i,
    input  tap_t                            tap_i,
    input  logic        [SP_NUM_FAULTS-1:0] fault_i,
    input  logic                            eval_i,
    input  logic                            sw_trig_i,
    input  logic                            arm_i,
    input  logic                            clear_i,
    input  logic        [    SP_TIME_W-1:0] ts_i,
    output logic                            fire_o,
    output logic                            trig_o,
    output logic                            idle_next_o,
    output seq_status_t                     status_o
);

  // cfg_t is sized by the package, so the parameters must agree with it; stage_count is a
  // 4-bit field, which bounds the number of stages.
  if (TRIG_STAGES != SP_TRIG_STAGES || CNT_W != SP_CNT_W) begin : gen_bad_pkg_sizes
    $fatal(
        1,
        "sp_trig_seq: TRIG_STAGES and CNT_W must equal SP_TRIG_STAGES and SP_CNT_W of ",
        "survey_probe_pkg (cfg_t is sized by them): set them in the package"
    );
  end
  if (TRIG_STAGES < 1 || TRIG_STAGES > 15) begin : gen_bad_trig_stages
    $fatal(1, "sp_trig_seq: TRIG_STAGES must be 1 to 15 (stage_count is a 4-bit field)");
  end
  if (CNT_W < 1 || CNT_W > 32) begin : gen_bad_cnt_w
    $fatal(1, "sp_trig_seq: CNT_W must be 1 to 32 (one register word per counter field)");
  end

  localparam int unsigned StageW = SP_STAGE_W;
  // Stage compares are one bit wider than stage_count, which holds every stage index.
  localparam int unsigned StageCmpW = $bits(cfg_i.stage_count) + 1;
  localparam logic [SP_EVT_W-1:0] TrigCountMax = '1;

  // ---------------------------------------------------------------------------------------------
  // State: stage (binary for status and compares, one-hot for selects), repeat count, timer,
  // and the flags precomputed for the current state. The flags are kept only while the timer
  // runs (stage > 0 or a partial count); in the idle state the count and the timer are zero, so
  // the leave condition c == R-1 reduces to R == 1, a decode of the active copy's flops in that
  // same cycle, and no timeout can be due. So no flag is ever computed from the next cycle's
  // configuration: the first cycle after a landing, which is idle, reads its settings straight
  // from the new active copy.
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
  logic                   leave_q;  // running and count == R-1: the next match leaves the stage
  logic                   leave_d;
  logic                   timeout_q;  // running, T != 0 and timer == T-1: this cycle times out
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
    assign rep_le1_vec[stage_idx] = cfg_i.stage[stage_idx].repeat_count <= CNT_W'(1);
    assign tmo_eq1_vec[stage_idx] = cfg_i.stage[stage_idx].timeout == CNT_W'(1);
  end

  if (TRIG_STAGES > 1) begin : gen_next_oh
    assign stage_next_oh = {stage_oh_q[TRIG_STAGES-2:0], 1'b0};
  end else begin : gen_next_oh_single
    // A single stage is always the last one: it never advances.
    assign stage_next_oh = 1'b0;
  end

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

  // The current stage is the last one in use (s == S-1, as s+1 == S).
  logic last_cur;
  assign last_cur = StageCmpW'(stage_q) + StageCmpW'(1) == StageCmpW'(cfg_i.stage_count);

  // Flags for a stay in the stage, from the flops: count+1 == R-1 and timer+1 == T-1.
  logic [CNT_W:0] count_plus2;
  logic [CNT_W:0] timer_plus2;
  logic           leave_inc;
  logic           timeout_inc;

  assign count_plus2 = {1'b0, count_q} + (CNT_W + 1)'(2);
  assign timer_plus2 = {1'b0, timer_q} + (CNT_W + 1)'(2);
  assign leave_inc   = count_plus2 == {1'b0, repeat_cur};
  assign timeout_inc = timer_plus2 == {1'b0, timeout_cur};

  // ---------------------------------------------------------------------------------------------
  // Cycle update (doc: sequencer state and cycle update). Every outcome is formed for both values
  // of the current stage's match from flops and commands, and the match only selects, so fire
  // and idle_next are one mux behind the comparators (the E stage's longest chain runs from the
  // fault vector through the match and idle_next into the configuration shadow).
  // ---------------------------------------------------------------------------------------------
  logic leave_flag;  // c == R-1 in the current state
  logic leave_last;  // a match leaves the last stage in use: it fires
  logic timeout_now;  // the timer runs and expires in this cycle
  logic fire_if_match;
  logic fire_if_miss;
  logic idle_if_match;
  logic idle_if_miss;
  logic advance_if_match;
  logic go_idle;
  logic advance;
  logic fire;

  assign leave_flag = running_q ? leave_q : rep_le1_cur;
  assign leave_last = leave_flag && last_cur;
  assign timeout_now = running_q && timeout_q;

  // A match leaves the stage (fire or advance), or loses to the timeout, or counts.
  assign fire_if_match = eval_i && (sw_trig_i || leave_last);
  assign idle_if_match = !eval_i || sw_trig_i || leave_last || (!leave_flag && timeout_now);
  assign advance_if_match = eval_i && !sw_trig_i && leave_flag && !last_cur;
  // A miss times out, or keeps or restarts the count; stage 0 with no count left is idle.
  assign fire_if_miss = eval_i && sw_trig_i;
  assign idle_if_miss = !eval_i || sw_trig_i || timeout_now ||
      (stage_oh_q[0] && (consec_cur || !running_q));

  assign fire = match_cur ? fire_if_match : fire_if_miss;
  assign go_idle = match_cur ? idle_if_match : idle_if_miss;
  assign advance = match_cur && advance_if_match;

  always_comb begin
    if (go_idle) begin
      stage_d    = '0;
      stage_oh_d = TRIG_STAGES'(1);
      count_d    = '0;
      timer_d    = '0;
      leave_d    = 1'b0;  // the idle state decodes its leave condition from the settings
      timeout_d  = 1'b0;  // and runs no timer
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
        leave_d = leave_flag;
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
      leave_q    <= 1'b0;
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
  logic                 trig_q;
  logic [ SP_EVT_W-1:0] trig_count_q;
  logic [ SP_EVT_W-1:0] trig_count_d;
  logic [SP_TIME_W-1:0] trig_ts_q;

  // A fire in the cycle of ARM or CLEAR counts after the clear: no fire is lost. The increment
  // is formed from the flops alone and the fire only enables the update.
  logic                 trig_count_clr;
  logic                 trig_count_en;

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

  // The specification's cycle update, written from the counters and the settings rather than
  // from the flags, as the reference for the flag-based decision above.
  logic              spec_running;
  logic              spec_match;
  logic              spec_fire;
  logic              spec_idle;
  logic [StageW-1:0] spec_stage;
  logic [ CNT_W-1:0] spec_count;
  logic [ CNT_W-1:0] spec_timer;

  assign spec_running = (stage_q != '0) || (count_q != '0);
  assign spec_match   = match_vec[stage_q];

  always_comb begin
    spec_fire  = 1'b0;
    spec_stage = '0;
    spec_count = '0;
    spec_timer = '0;
    if (!eval_i) begin
      spec_fire = 1'b0;
    end else if (sw_trig_i) begin
      spec_fire = 1'b1;
    end else if (spec_match && (count_q == repeat_eff - CNT_W'(1))) begin
      if (32'(stage_q) + 32'd1 == 32'(cfg_i.stage_count)) begin
        spec_fire = 1'b1;
      end else begin
        spec_stage = stage_q + StageW'(1);
      end
    end else if (spec_running && (timeout_cur != '0) && (timer_q == timeout_cur - CNT_W'(1))) begin
      spec_fire = 1'b0;
    end else begin
      spec_stage = stage_q;
      spec_count = spec_match ? count_q + CNT_W'(1) : (consec_cur ? '0 : count_q);
      spec_timer = spec_running ? timer_q + CNT_W'(1) : '0;
      if (stage_q == '0 && spec_count == '0) begin
        spec_timer = '0;
      end
    end
  end
  assign spec_idle = (spec_stage == '0) && (spec_count == '0);

  a_spec_fire :
  assert property (##1 fire_o == spec_fire);
  a_spec_idle_next :
  assert property (##1 idle_next_o == spec_idle);
  a_spec_next_stage :
  assert property (##1 1'b1 |=> stage_q == $past(spec_stage));
  a_spec_next_count :
  assert property (##1 1'b1 |=> count_q == $past(spec_count));
  a_spec_next_timer :
  assert property (##1 1'b1 |=> timer_q == $past(spec_timer));

  // The stage stays among those in use while armed.
  a_stage_in_use :
  assert property (##1 eval_i |-> StageCmpW'(stage_q) < StageCmpW'(cfg_i.stage_count));
  // The one-hot stage and the binary stage agree.
  a_stage_onehot :
  assert property (##1 stage_oh_q == (TRIG_STAGES'(1) << stage_q));
  // The running flop is the complement of idle (stage 0, no partial count); idle has no timer
  // and keeps no flag.
  a_running_def :
  assert property (##1 running_q == ((stage_q != '0) || (count_q != '0)));
  a_idle_clear :
  assert property (##1 !running_q |-> timer_q == '0 && !leave_q && !timeout_q);
  // The flags equal their definitions under the configuration now active.
  a_leave_flag :
  assert property (##1 leave_flag == (count_q == repeat_eff - CNT_W'(1)));
  a_timeout_flag :
  assert property (##1 running_q |->
                   timeout_q == ((timeout_cur != '0) && (timer_q == timeout_cur - CNT_W'(1))));
  // The count stays below R, the timer below a nonzero timeout.
  a_count_below_repeat :
  assert property (##1 count_q < repeat_eff);
  a_timer_below_timeout :
  assert property (##1 (timeout_cur != '0) |-> timer_q < timeout_cur);

  // Safe reconfiguration: the active configuration changes only at the end of an idle_next
  // cycle, so the state evaluated first under new settings is always the idle state; and the
  // next-cycle copy is checked against it where both copies are visible (shadow and top).
  a_cfg_changes_after_idle_next :
  assert property (!idle_next_o |=> $stable(cfg_i));
  a_cfg_change_meets_idle :
  assert property (##1 !$stable(cfg_i) |-> !running_q && stage_q == '0 && count_q == '0);

  // Fire needs evaluation and returns to idle; disarmed is idle and never fires.
  a_fire_needs_eval :
  assert property (fire_o |-> eval_i);
  a_fire_goes_idle :
  assert property (fire_o |-> idle_next_o);
  a_not_eval_idle :
  assert property (!eval_i |-> idle_next_o && !fire_o);
  a_sw_trig_fires :
  assert property (eval_i && sw_trig_i |-> fire_o);
  a_advance_one_stage :
  assert property (advance |=> stage_q == $past(stage_q) + StageW'(1));
  // trig_o shows the fire of the previous cycle.
  a_trig_after_fire :
  assert property (fire_o |=> trig_o);
  a_no_trig_without_fire :
  assert property (!fire_o |=> !trig_o);
  // The trigger count: ARM and CLEAR clear it and a fire in their cycle counts; otherwise it
  // moves by one per fire and saturates. The timestamp is that of the last fire.
  a_count_clear :
  assert property (arm_i || clear_i |=> trig_count_q == SP_EVT_W'($past(fire_o)));
  a_count_holds :
  assert property (!arm_i && !clear_i && !fire_o |=> $stable(trig_count_q));
  logic [SP_EVT_W-1:0] trig_count_inc;
  logic                trig_count_step;
  assign trig_count_inc  = trig_count_q + SP_EVT_W'(1);
  assign trig_count_step = !arm_i && !clear_i && fire_o && (trig_count_q != TrigCountMax);
  a_count_steps :
  assert property (trig_count_step |=> trig_count_q == $past(trig_count_inc));
  a_count_saturates :
  assert property ((trig_count_q == TrigCountMax) && !arm_i && !clear_i |=>
                   trig_count_q == TrigCountMax);
  a_trig_ts :
  assert property (fire_o |=> trig_ts_q == $past(ts_i));
  a_trig_ts_holds :
  assert property (!fire_o |=> $stable(trig_ts_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
