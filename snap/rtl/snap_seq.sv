// snap_seq: pass sequencer of the snapshot chain. Takes the trigger sources (trig_i, software,
// periodic timer), accepts, misses or refuses them, and sends the token trains of the capture
// and dump, select and chain-length passes; the head beat follows its token by one cycle.

module snap_seq
  import snap_pkg::*;
#(
    parameter int unsigned SEGMENTS = SNAP_SEGMENTS,
    parameter int unsigned CHAIN_W  = SNAP_CHAIN_W
) (
    input  logic                          clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          trig_i,
    input  logic                          sw_trig_i,
    input  logic                          test_cmd_i,
    input  logic                          rearm_cmd_i,
    input  logic                          landed_i,
    // The configuration struct and the geometry come whole; the sequencer uses the trigger
    // enables, the mask, the period, the beats and the lanes.
    // verilator lint_off UNUSEDSIGNAL
    input  snap_cfg_t                     staged_i,
    input  snap_cfg_t                     active_i,
    input  snap_geom_t                    geom_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          mem_full_i,
    input  logic                          sel_done_i,
    input  logic                          test_done_i,
    input  logic                          payload_done_i,
    input  logic                          snap_done_i,
    output snap_ctl_t                     chain_ctl_o,
    output logic       [     CHAIN_W-1:0] chain_head_o,
    output logic                          land_en_o,
    output logic                          accept_o,
    output logic       [             1:0] source_o,
    output logic                          cap_cycle_o,
    output logic                          missed_o,
    output logic                          refused_o,
    output logic       [SNAP_NUM_SRC-1:0] sources_o,
    output logic                          select_start_o,
    output logic                          rearm_apply_o,
    output logic                          test_start_o,
    output logic                          dump_start_o,
    output logic                          abandon_o,
    output logic                          select_timeout_o,
    output logic                          running_o,
    output logic                          selecting_o,
    output logic                          testing_o,
    output logic                          rearm_pend_o,
    output logic                          test_pend_o,
    output logic       [SNAP_BEATS_W-1:0] dump_cycles_o
);

  if (SEGMENTS < 1 || SEGMENTS > SNAP_MAX_SEGMENTS) begin : gen_bad_segments
    $fatal(1, "snap_seq: SEGMENTS must be 1 to 32");
  end

  localparam snap_cfg_t CfgReset = snap_cfg_reset(SEGMENTS, 6'(CHAIN_W));
  // The test marker: lane j is j mod 2.
  function automatic logic [CHAIN_W-1:0] test_marker();
    logic [CHAIN_W-1:0] marker;
    for (int lane = 0; lane < CHAIN_W; lane++) begin
      marker[lane] = lane[0];
    end
    return marker;
  endfunction

  localparam logic [CHAIN_W-1:0] Marker = test_marker();

  // A one-bit beat on lane 0, the other lanes 0.
  function automatic logic [CHAIN_W-1:0] lane0(logic value);
    logic [CHAIN_W-1:0] beat;
    beat    = '0;
    beat[0] = value;
    return beat;
  endfunction
  localparam logic [SNAP_CNT_W-1:0] CapCount = SNAP_CNT_W'(SEGMENTS - 1);
  localparam logic [SNAP_CNT_W-1:0] LastSelect = SNAP_CNT_W'(SEGMENTS - 1);
  localparam logic [SNAP_BEATS_W-1:0] CyclesMax = '1;
  localparam logic [SNAP_BEATS_W-1:0] SelectWatchdog = SNAP_BEATS_W'(SEGMENTS + SNAP_ABANDON_SLACK);

  typedef enum logic [2:0] {
    SEQ_IDLE      = 3'd0,
    SEQ_CAPTURE   = 3'd1,
    SEQ_DUMP      = 3'd2,
    SEQ_DRAIN     = 3'd3,
    SEQ_SELECT    = 3'd4,
    SEQ_SEL_WAIT  = 3'd5,
    SEQ_TEST      = 3'd6,
    SEQ_TEST_WAIT = 3'd7
  } seq_e;

  // -------------------------------------------------------------------------------------------
  // Trigger sources: trig_i lands in a flop first
  // -------------------------------------------------------------------------------------------
  logic                    trig_q;
  logic [            31:0] timer_q;
  logic                    timer_fire;
  logic [SNAP_NUM_SRC-1:0] sources;
  logic                    any_trigger;
  logic                    idle;
  seq_e                    state_q;
  seq_e                    state_d;

  assign timer_fire = timer_q == '0;
  assign sources = {timer_fire && active_i.periodic_en, sw_trig_i, trig_q && active_i.trig_in_en};
  assign any_trigger = sources != '0;
  assign idle = state_q == SEQ_IDLE;

  // Commands that wait for an idle cycle. An idle cycle serves a commit landing and a queued
  // REARM first, then a chain-length test, and only then a trigger, so no trigger source can
  // keep a commit from landing; a commit lands never during a pass.
  logic rearm_pend_q;
  logic test_pend_q;
  logic rearm_req;
  logic test_req;
  logic testing;
  logic idle_taken;

  assign testing = state_q == SEQ_TEST || state_q == SEQ_TEST_WAIT;
  assign rearm_req = rearm_cmd_i || rearm_pend_q;
  assign test_req = test_pend_q || (test_cmd_i && !testing);
  assign land_en_o = idle;
  assign rearm_apply_o = rearm_req && idle;
  assign select_start_o = landed_i && (staged_i.mask != active_i.mask);
  assign test_start_o = test_req && idle && !landed_i;
  assign idle_taken = landed_i || rearm_apply_o || test_start_o;

  assign accept_o = any_trigger && idle && !idle_taken && !mem_full_i;
  assign missed_o = any_trigger && (!idle || idle_taken);
  assign refused_o = any_trigger && idle && !idle_taken && mem_full_i;
  assign sources_o = sources;
  assign source_o = sources[0] ? SNAP_SRC_TRIG_IN : (sources[1] ? SNAP_SRC_SOFTWARE :
                                                     SNAP_SRC_PERIODIC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q       <= 1'b0;
      timer_q      <= CfgReset.period - 32'd1;
      rearm_pend_q <= 1'b0;
      test_pend_q  <= 1'b0;
    end else begin
      trig_q       <= trig_i;
      rearm_pend_q <= rearm_req && !rearm_apply_o;
      test_pend_q  <= test_req && !test_start_o;
      if (landed_i) begin
        timer_q <= staged_i.period - 32'd1;
      end else if (rearm_apply_o || timer_fire) begin
        timer_q <= active_i.period - 32'd1;
      end else begin
        timer_q <= timer_q - 32'd1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Passes
  // -------------------------------------------------------------------------------------------
  snap_ctl_t                    ctl_d;
  snap_ctl_t                    ctl_q;
  logic      [     CHAIN_W-1:0] head_d;
  logic      [     CHAIN_W-1:0] head_pre_q;
  logic      [     CHAIN_W-1:0] head_q;
  logic      [SNAP_BEATS_W-1:0] count_q;
  logic      [SNAP_BEATS_W-1:0] count_d;
  logic      [  SNAP_CNT_W-1:0] select_idx_q;
  logic      [  SNAP_CNT_W-1:0] select_idx_d;
  logic      [            31:0] select_mask;

  function automatic snap_ctl_t shift_token(snap_mode_e mode,
                                            logic [SNAP_LANES_LOG2_W-1:0] lanes_log2);
    snap_ctl_t token;
    token = '0;
    token.mode = mode;
    token.shift = 1'b1;
    token.lanes_log2 = lanes_log2;
    return token;
  endfunction

  // The first select beat goes out in the landing cycle, before the active copy changes.
  assign select_mask = idle ? staged_i.mask : active_i.mask;
  assign cap_cycle_o = state_q == SEQ_CAPTURE && count_q == '0;
  assign select_timeout_o = state_q == SEQ_SEL_WAIT && !sel_done_i && count_q == SelectWatchdog;
  assign dump_start_o = cap_cycle_o;

  always_comb begin
    state_d      = state_q;
    ctl_d        = '0;
    head_d       = '0;
    count_d      = count_q;
    select_idx_d = select_idx_q;
    case (state_q)
      SEQ_IDLE: begin
        if (accept_o) begin
          ctl_d.cap = 1'b1;
          ctl_d.cnt = CapCount;
          ctl_d.mode = SNAP_MODE_NONE;
          count_d = SNAP_BEATS_W'(CapCount);
          state_d = SEQ_CAPTURE;
        end else if (select_start_o) begin
          ctl_d = shift_token(SNAP_MODE_SELECT, '0);
          head_d = lane0(select_mask[0]);
          select_idx_d = SNAP_CNT_W'(1);
          count_d = '0;
          state_d = (SEGMENTS == 1) ? SEQ_SEL_WAIT : SEQ_SELECT;
        end else if (test_start_o) begin
          ctl_d   = shift_token(SNAP_MODE_TEST, '0);
          head_d  = ~Marker;
          state_d = SEQ_TEST;
        end
      end
      // Counts down to the capture cycle; the first dump token leaves in it.
      SEQ_CAPTURE: begin
        if (count_q == '0) begin
          ctl_d   = shift_token(SNAP_MODE_DUMP, geom_i.lanes_log2);
          count_d = geom_i.beats - SNAP_BEATS_W'(1);
          state_d = SEQ_DUMP;
        end else begin
          count_d = count_q - SNAP_BEATS_W'(1);
        end
      end
      SEQ_DUMP: begin
        ctl_d   = shift_token(SNAP_MODE_DUMP, geom_i.lanes_log2);
        count_d = count_q - SNAP_BEATS_W'(1);
        if (count_q == SNAP_BEATS_W'(1)) begin
          state_d = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        if (snap_done_i) begin
          state_d = SEQ_IDLE;
        end
      end
      SEQ_SELECT: begin
        ctl_d = shift_token(SNAP_MODE_SELECT, '0);
        head_d = lane0(select_mask[select_idx_q]);
        select_idx_d = select_idx_q + SNAP_CNT_W'(1);
        if (select_idx_q == LastSelect) begin
          state_d = SEQ_SEL_WAIT;
        end
      end
      // A chain that does not return every select beat ends the pass at the watchdog.
      SEQ_SEL_WAIT: begin
        count_d = count_q + SNAP_BEATS_W'(1);
        if (sel_done_i || select_timeout_o) begin
          state_d = SEQ_IDLE;
        end
      end
      SEQ_TEST: begin
        ctl_d   = shift_token(SNAP_MODE_TEST, '0);
        head_d  = Marker;
        state_d = SEQ_TEST_WAIT;
      end
      SEQ_TEST_WAIT: begin
        if (test_done_i) begin
          state_d = SEQ_IDLE;
        end
      end
      default: state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SEQ_IDLE;
      ctl_q        <= '0;
      head_pre_q   <= '0;
      head_q       <= '0;
      count_q      <= '0;
      select_idx_q <= '0;
    end else begin
      state_q      <= state_d;
      ctl_q        <= ctl_d;
      head_pre_q   <= head_d;
      head_q       <= head_pre_q;
      count_q      <= count_d;
      select_idx_q <= select_idx_d;
    end
  end

  assign chain_ctl_o  = ctl_q;
  assign chain_head_o = head_q;

  // -------------------------------------------------------------------------------------------
  // Dump length and the watchdog: cycles from the first dump token (1 in that cycle)
  // -------------------------------------------------------------------------------------------
  logic [SNAP_BEATS_W-1:0] dump_cyc_q;
  logic [SNAP_BEATS_W-1:0] dump_cycles_q;
  logic                    payload_seen_q;
  logic                    abandoned_q;
  logic                    in_dump;
  logic [  SNAP_BEATS_W:0] abandon_at;

  assign in_dump = state_q == SEQ_DUMP || state_q == SEQ_DRAIN;
  assign abandon_at = {1'b0, geom_i.beats} + (SNAP_BEATS_W + 1)'(SNAP_ABANDON_SLACK);
  assign abandon_o = in_dump && !payload_seen_q && !abandoned_q &&
      ({1'b0, dump_cyc_q} == abandon_at);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_cyc_q     <= '0;
      dump_cycles_q  <= '0;
      payload_seen_q <= 1'b0;
      abandoned_q    <= 1'b0;
    end else begin
      if (dump_start_o) begin
        dump_cyc_q     <= SNAP_BEATS_W'(1);
        payload_seen_q <= 1'b0;
        abandoned_q    <= 1'b0;
      end else if (in_dump && dump_cyc_q != CyclesMax) begin
        dump_cyc_q <= dump_cyc_q + SNAP_BEATS_W'(1);
      end
      if (in_dump && payload_done_i) begin
        payload_seen_q <= 1'b1;
        dump_cycles_q  <= dump_cyc_q;
      end
      if (abandon_o) begin
        abandoned_q <= 1'b1;
      end
    end
  end

  assign dump_cycles_o = dump_cycles_q;
  assign running_o     = state_q == SEQ_CAPTURE || in_dump;
  assign selecting_o   = state_q == SEQ_SELECT || state_q == SEQ_SEL_WAIT;
  assign testing_o     = testing;
  assign rearm_pend_o  = rearm_pend_q;
  assign test_pend_o   = test_pend_q;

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

  // One outcome per trigger cycle; a capture token only from an accept; a pass never starts
  // while another runs; a dump has at least two beats.
  a_one_outcome :
  assert property ($onehot0({accept_o, missed_o, refused_o}));
  a_outcome_needs_trigger :
  assert property ((accept_o || missed_o || refused_o) |-> any_trigger);
  a_cap_from_accept :
  assert property (ctl_d.cap |-> accept_o);
  a_one_start :
  assert property ($onehot0({accept_o, select_start_o, test_start_o}));
  a_select_start_idle :
  assert property (select_start_o |-> idle);
  a_beats_min :
  assert property (dump_start_o |-> geom_i.beats >= SNAP_BEATS_W'(2));
  a_token_train :
  assert property (state_q == SEQ_DUMP |-> ctl_d.shift && ctl_d.mode == SNAP_MODE_DUMP);
  a_state_known :
  assert property (!$isunknown(state_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
