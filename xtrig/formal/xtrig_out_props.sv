// xtrig_out_props: one output's one-shot and delay against the specification's table: a
// request of a port that is down is discarded, a spent one-shot blocks, a running delay
// merges, else it is launched with the DELAY of its own cycle and arrives that many cycles
// later whatever later COMMITs change. Bound into xtrig_out; immediate assertions for the
// proof (FORMAL), concurrent ones in simulation.

// The reference flops and some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module xtrig_out_props
  import xtrig_pkg::*;
#(
    parameter bit ASYNC = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  port_up_i,
    input logic                  req_i,
    input logic [XT_DELAY_W-1:0] delay_i,
    input logic                  oneshot_i,
    input logic                  rearm_i,
    input logic                  spent_o,
    input logic                  fired_o,
    input logic [           1:0] merged_o,
    input logic [XT_TIMER_W-1:0] timer_q,
    input logic                  arrival
);

  logic                  ref_spent;
  logic [XT_TIMER_W-1:0] ref_timer;
  logic                  ref_busy;
  logic                  ref_blocked;
  logic                  ref_merge;
  logic                  ref_launch;
  logic                  ref_arrival;

  // The table's rules in order: discarded, blocked, merged, launched (delay 0 or not).
  assign ref_busy = ref_timer != '0;
  assign ref_blocked = oneshot_i && ref_spent && !rearm_i;
  assign ref_merge = req_i && port_up_i && !ref_blocked && ref_busy;
  assign ref_launch = req_i && port_up_i && !ref_blocked && !ref_busy;
  assign ref_arrival = (port_up_i && (ref_timer == XT_TIMER_W'(1)))
      || (ref_launch && (delay_i == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_spent <= 1'b0;
      ref_timer <= '0;
    end else begin
      // REARM clears every spent bit at the end of its cycle; a one-shot launch in that
      // cycle still leaves it spent.
      ref_spent <= (ref_spent && !rearm_i) || (ref_launch && oneshot_i);
      if (!port_up_i) begin
        ref_timer <= '0;
      end else if (ref_launch && (delay_i != '0)) begin
        ref_timer <= delay_i[XT_TIMER_W-1:0];
      end else if (ref_busy) begin
        ref_timer <= ref_timer - XT_TIMER_W'(1);
      end
    end
  end

  bit rst_seen = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
    else rst_seen <= rst_seen;
  end

  logic p_spent;
  logic p_timer;
  logic p_arrival;
  logic p_fired;  // same-clock output: fired exactly at an arrival
  logic p_merged;  // same-clock output: a merge exactly when a running delay takes a request

  assign p_spent   = spent_o == ref_spent;
  assign p_timer   = timer_q == ref_timer;
  assign p_arrival = arrival == ref_arrival;
  assign p_fired   = ASYNC || (fired_o == ref_arrival);
  assign p_merged  = ASYNC || (merged_o == {1'b0, ref_merge});

`ifdef FORMAL
  always_comb begin
    if (rst_ni && rst_seen) begin
      assert (p_spent);
      assert (p_timer);
      assert (p_arrival);
      assert (p_fired);
      assert (p_merged);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);
  // Random initial state may meet the first edge before the reset: from the second edge on.
  a_out_spent :
  assert property (##1 p_spent);
  a_out_timer :
  assert property (##1 p_timer);
  a_out_arrival :
  assert property (##1 p_arrival);
  a_out_fired :
  assert property (##1 p_fired);
  a_out_merged :
  assert property (##1 p_merged);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
