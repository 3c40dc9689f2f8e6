// tcomp_capture: capture states of the trace compressor on the E stage (IDLE, PRE, POST,
// DONE): ARM and DISARM, the trigger and its post-trigger count, the room stop that keeps the
// trigger's sync point in the ring, the drain to DONE, and the capture counters.

module tcomp_capture
  import tcomp_pkg::*;
#(
    parameter int unsigned RING_WORDS  = 1024,
    parameter int unsigned WORD_W      = 128,
    parameter int unsigned PW          = 19,
    parameter int unsigned ROOM_MARGIN = 386,
    parameter bit          AUTO_ARM    = 1'b1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      arm_i,
    input  logic                      disarm_i,
    input  logic                      sw_trig_i,
    input  logic                      l_valid_i,
    input  logic                      l_trig_i,
    input  logic                      trig_in_en_i,
    // verilator lint_off UNUSEDSIGNAL
    // COMMIT keeps the count at or below TC_POST_MAX, so its upper bits are zero.
    input  logic      [         31:0] post_count_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [       PW-1:0] pos_i,
    input  logic                      sync_i,
    input  logic                      drain_done_i,
    output logic                      cap_o,
    output logic                      stop_o,
    output logic                      clear_o,
    output logic                      trig_o,
    output logic                      place_o,
    output tc_state_e                 state_o,
    output logic                      draining_o,
    output logic                      placed_o,
    output tc_stop_e                  stop_cause_o,
    output logic      [TC_POST_W-1:0] post_left_o,
    output logic      [ TC_CNT_W-1:0] records_o,
    output logic      [ TC_CNT_W-1:0] cycles_o,
    output logic                      done_o,
    output logic                      room_stop_o
);

  localparam int unsigned LgWord = $clog2(WORD_W);
  localparam int unsigned LiveStages = 3;  // I, C and L hold no record until reset has passed
  localparam logic [TC_CNT_W-1:0] CountMax = '1;

  if ((RING_WORDS - 1) * WORD_W < ROOM_MARGIN) begin : gen_bad_room
    $fatal(1, "tcomp_capture: the ring is too small for the room margin");
  end
  if (PW <= $clog2(RING_WORDS * WORD_W)) begin : gen_bad_pw
    $fatal(1, "tcomp_capture: PW must exceed clog2(RING_WORDS * WORD_W)");
  end

  // -------------------------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------------------------
  tc_state_e                  state_q;
  tc_state_e                  state_d;
  logic                       draining_q;
  logic                       draining_d;
  logic                       placed_q;
  logic                       placed_d;
  tc_stop_e                   cause_q;
  tc_stop_e                   cause_d;
  logic      [ TC_POST_W-1:0] post_left_q;
  logic      [ TC_POST_W-1:0] post_left_d;
  logic                       post_zero_q;  // post_left_q is 0, a flop ahead of the decision
  logic                       sw_trig_q;
  logic      [        PW-1:0] limit_q;  // LIMIT of the room rule
  logic                       room_q;  // room for this cycle, from the previous one
  logic      [LiveStages-1:0] live_q;
  logic      [  TC_CNT_W-1:0] records_q;
  logic      [  TC_CNT_W-1:0] cycles_q;

  logic                       running;
  logic                       armed;
  logic                       trig;
  logic                       cap;
  logic                       stop;
  logic                       place;
  logic                       done;
  logic                       room_stop;

  // DISARM acts whenever the capture runs; the live flag only keeps the E cycles before the
  // first record after reset from being captured (no trigger, post count or room stop there).
  assign running = (state_q == TC_PRE || state_q == TC_POST) && !draining_q;
  assign armed = running && live_q[LiveStages-1];
  assign trig = (l_trig_i && trig_in_en_i) || sw_trig_q;

  always_comb begin
    state_d     = state_q;
    draining_d  = draining_q;
    placed_d    = placed_q;
    cause_d     = cause_q;
    post_left_d = post_left_q;
    cap         = 1'b0;
    stop        = 1'b0;
    place       = 1'b0;
    done        = 1'b0;
    room_stop   = 1'b0;
    if (arm_i) begin
      // ARM restarts from any state; it wins over DISARM.
      state_d     = TC_PRE;
      draining_d  = 1'b0;
      placed_d    = 1'b0;
      cause_d     = TC_STOP_NONE;
      post_left_d = '0;
    end else if (draining_q) begin
      if (drain_done_i) begin
        state_d    = TC_DONE;
        draining_d = 1'b0;
        done       = 1'b1;
      end
    end else if (running && disarm_i) begin
      stop       = 1'b1;
      draining_d = 1'b1;
      cause_d    = TC_STOP_DISARM;
    end else if (armed) begin
      if (state_q == TC_PRE) begin
        cap = 1'b1;
        if (trig) begin
          place       = 1'b1;
          placed_d    = 1'b1;
          state_d     = TC_POST;
          post_left_d = post_count_i[TC_POST_W-1:0];
        end
      end else if (post_zero_q) begin
        stop       = 1'b1;
        draining_d = 1'b1;
        cause_d    = TC_STOP_POST;
      end else if (!room_q) begin
        stop       = 1'b1;
        draining_d = 1'b1;
        cause_d    = TC_STOP_ROOM;
        room_stop  = 1'b1;
      end else begin
        cap         = 1'b1;
        post_left_d = post_left_q - 1'b1;
      end
    end
  end

  // LIMIT follows every sync cycle in PRE (the trigger cycle included) and is frozen in POST.
  // The room of the next cycle compares it with this cycle's position; right after a sync in
  // PRE the new LIMIT is a whole ring ahead, so there is room by construction.
  logic [PW-1:0] limit_d;
  logic [PW-1:0] room_left;
  logic          limit_follow;

  assign limit_follow = sync_i && (state_q == TC_PRE);
  assign limit_d = limit_follow ?
      {pos_i[PW-1:LgWord] + (PW - LgWord)'(RING_WORDS), {LgWord{1'b0}}} : limit_q;
  assign room_left = limit_q - pos_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= AUTO_ARM ? TC_PRE : TC_IDLE;
      draining_q  <= 1'b0;
      placed_q    <= 1'b0;
      cause_q     <= TC_STOP_NONE;
      post_left_q <= '0;
      post_zero_q <= 1'b1;
      sw_trig_q   <= 1'b0;
      limit_q     <= '0;
      room_q      <= 1'b0;
      live_q      <= '0;
      records_q   <= '0;
      cycles_q    <= '0;
    end else begin
      state_q     <= state_d;
      draining_q  <= draining_d;
      placed_q    <= placed_d;
      cause_q     <= cause_d;
      post_left_q <= post_left_d;
      post_zero_q <= post_left_d == '0;
      sw_trig_q   <= sw_trig_i;
      limit_q     <= limit_d;
      room_q      <= limit_follow || (32'(room_left) >= ROOM_MARGIN);
      live_q      <= {live_q[LiveStages-2:0], 1'b1};
      if (arm_i) begin
        records_q <= '0;
        cycles_q  <= '0;
      end else if (cap) begin
        if (cycles_q != CountMax) begin
          cycles_q <= cycles_q + 1'b1;
        end
        if (l_valid_i && records_q != CountMax) begin
          records_q <= records_q + 1'b1;
        end
      end
    end
  end

  assign cap_o        = cap;
  assign stop_o       = stop;
  assign clear_o      = arm_i;
  assign trig_o       = cap && trig;
  assign place_o      = place;
  assign done_o       = done;
  assign room_stop_o  = room_stop;
  assign state_o      = state_q;
  assign draining_o   = draining_q;
  assign placed_o     = placed_q;
  assign stop_cause_o = cause_q;
  assign post_left_o  = post_left_q;
  assign records_o    = records_q;
  assign cycles_o     = cycles_q;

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
  default disable iff (!rst_ni || !rst_seen); a_state_known :
  assert property (!$isunknown({state_q, draining_q}));
  a_cap_or_stop :
  assert property (!(cap && stop));
  // A capture needs the live flag; a stop needs only a running capture, and before the first
  // record only a DISARM stops it. A DISARM in a running capture always stops it.
  a_cap_armed :
  assert property (cap |-> armed && !arm_i && !disarm_i);
  a_stop_running :
  assert property (stop |-> running && !arm_i);
  a_stop_before_live :
  assert property (stop && !live_q[LiveStages-1] |-> disarm_i);
  a_disarm_stops :
  assert property (disarm_i && running && !arm_i |-> stop && cause_d == TC_STOP_DISARM);
  // Capture only in PRE and POST; a stop starts the drain, the drain ends in DONE.
  a_post_placed :
  assert property (state_q == TC_POST |-> placed_q);
  a_stop_drains :
  assert property (stop |=> draining_q);
  a_done_from_drain :
  assert property (done |-> draining_q && drain_done_i);
  a_drain_done_only_draining :
  assert property (drain_done_i |-> draining_q);
  a_post_zero_flag :
  assert property (post_zero_q == (post_left_q == '0));
  a_idle_needs_no_auto :
  assert property (AUTO_ARM |-> state_q != TC_IDLE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
