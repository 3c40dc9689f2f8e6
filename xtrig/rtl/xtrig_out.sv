// xtrig_out: one output of the matrix: the one-shot gate and the delay timer in clk_i, then
// the output stage: a clk_i flop for a same-clock port or an external output, or the pending
// bit, the handshake crossing and the pulse flop in the port's domain for an asynchronous port.

module xtrig_out
  import xtrig_pkg::*;
#(
    parameter bit ASYNC = 1'b0
) (
    input  logic                  clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  port_clk_i,
    input  logic                  prst_ni,
    input  logic                  port_up_i,
    input  logic                  req_i,
    input  logic [XT_DELAY_W-1:0] delay_i,
    input  logic                  oneshot_i,
    input  logic                  rearm_i,
    output logic                  trig_o,
    output logic                  spent_o,
    output logic                  fired_o,
    output logic [           1:0] merged_o
);

  // -----------------------------------------------------------------------------------------
  // One-shot and delay (clk_i). A request of a port that is down is discarded; a spent
  // one-shot blocks; a running delay merges; else the request is launched.
  // -----------------------------------------------------------------------------------------
  logic                  spent_q;
  logic [XT_TIMER_W-1:0] timer_q;
  logic                  busy;
  logic                  fire;
  logic                  armed;
  logic                  take;
  logic                  merge_busy;
  logic                  launch;
  logic                  direct;
  logic                  arrival;

  assign busy       = timer_q != '0;
  assign fire       = timer_q == XT_TIMER_W'(1);
  assign armed      = !oneshot_i || !spent_q || rearm_i;
  assign take       = req_i && port_up_i && armed;
  assign merge_busy = take && busy;
  assign launch     = take && !busy;
  assign direct     = launch && (delay_i == '0);
  // While the port is down its arrivals are discarded and its timer is cleared.
  assign arrival    = (fire && port_up_i) || direct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= 1'b0;
      timer_q <= '0;
    end else begin
      if (rearm_i) begin
        spent_q <= launch && oneshot_i;
      end else if (launch && oneshot_i) begin
        spent_q <= 1'b1;
      end
      if (!port_up_i) begin
        timer_q <= '0;
      end else if (launch && !direct) begin
        timer_q <= delay_i[XT_TIMER_W-1:0];
      end else if (busy) begin
        timer_q <= timer_q - XT_TIMER_W'(1);
      end
    end
  end

  assign spent_o = spent_q;

  // -----------------------------------------------------------------------------------------
  // Output stage
  // -----------------------------------------------------------------------------------------
  if (ASYNC) begin : gen_async
    logic opend_q;
    logic pending;
    logic ready;
    logic cross_launch;
    logic dst_valid;
    logic pulse_q;

    // The pending output absorbs a further arrival (merged) until the crossing takes it.
    assign pending      = opend_q || arrival;
    assign cross_launch = pending && ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opend_q <= 1'b0;
      end else if (!port_up_i || cross_launch) begin
        opend_q <= 1'b0;
      end else begin
        opend_q <= pending;
      end
    end

    // One output per transfer: the payload is a constant.
    // verilator lint_off UNUSEDSIGNAL
    logic dst_data;
    // verilator lint_on UNUSEDSIGNAL

    cmn_hs_cross #(
        .DATA_W(1)
    ) u_cross (
        .src_clk_i  (clk_i),
        .src_rst_ni (rst_ni),
        .src_clr_i  (!port_up_i),
        .src_valid_i(pending),
        .src_ready_o(ready),
        .src_data_i (1'b1),
        .dst_clk_i  (port_clk_i),
        .dst_rst_ni (prst_ni),
        .dst_clr_i  (1'b0),
        .dst_valid_o(dst_valid),
        .dst_data_o (dst_data)
    );

    always_ff @(posedge port_clk_i or negedge prst_ni) begin
      if (!prst_ni) begin
        pulse_q <= 1'b0;
      end else begin
        pulse_q <= dst_valid;
      end
    end

    assign trig_o   = pulse_q;
    assign fired_o  = cross_launch;
    assign merged_o = 2'(merge_busy) + 2'(opend_q && arrival);
  end else begin : gen_sync
    logic pulse_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pulse_q <= 1'b0;
      end else begin
        pulse_q <= arrival;
      end
    end

    assign trig_o   = pulse_q;
    assign fired_o  = arrival;
    assign merged_o = {1'b0, merge_busy};

    // A same-clock output has no port clock or reset.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_port;
    assign unused_port = ^{port_clk_i, prst_ni};
    // verilator lint_on UNUSEDSIGNAL
  end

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

  // The active copy never holds a delay above 255; a fire and a direct arrival never meet;
  // a launched delay counts down to its arrival.
  a_delay_in_range :
  assert property (req_i |-> !delay_i[XT_DELAY_W-1]);
  a_one_arrival :
  assert property (!(fire && direct));
  a_timer_counts :
  assert property (busy && port_up_i |=> timer_q == $past(timer_q) - XT_TIMER_W'(1));
  a_oneshot_blocks :
  assert property (oneshot_i && spent_q && !rearm_i |-> !launch);
  a_known :
  assert property (!$isunknown({req_i, port_up_i, rearm_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
