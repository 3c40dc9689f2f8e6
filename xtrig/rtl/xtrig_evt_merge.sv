// xtrig_evt_merge: pending event kinds and the merged count in front of a crossing. The first
// event of a kind while the crossing is busy waits as a pending bit and is delivered with the
// next transfer; a further event of a pending kind is merged into that transfer's count.

module xtrig_evt_merge #(
    parameter int unsigned KINDS   = 2,
    parameter int unsigned COUNT_W = 8
) (
    input  logic               clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [  KINDS-1:0] evt_i,
    input  logic               ready_i,
    output logic               launch_o,
    output logic [  KINDS-1:0] kinds_o,
    output logic [COUNT_W-1:0] count_o,
    output logic [  KINDS-1:0] pend_o
);

  localparam int unsigned SumW = COUNT_W + $clog2(KINDS + 1);
  localparam logic [COUNT_W-1:0] CountMax = '1;

  logic [  KINDS-1:0] pend_q;
  logic [COUNT_W-1:0] merged_q;
  logic [  KINDS-1:0] dup;
  logic [   SumW-1:0] sum;

  assign kinds_o = pend_q | evt_i;
  assign dup     = pend_q & evt_i;

  always_comb begin
    sum = SumW'(merged_q);
    for (int kind = 0; kind < KINDS; kind++) begin
      sum = sum + SumW'(dup[kind]);
    end
  end

  // "255" stands for 255 or more: the matrix flags it, the count never wraps.
  assign count_o  = (sum > SumW'(CountMax)) ? CountMax : sum[COUNT_W-1:0];
  assign launch_o = ready_i && (kinds_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= '0;
      merged_q <= '0;
    end else if (launch_o) begin
      pend_q   <= '0;
      merged_q <= '0;
    end else begin
      pend_q   <= kinds_o;
      merged_q <= count_o;
    end
  end

  assign pend_o = pend_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  // A reset pulse between two edges voids the cycle's checks: rst_recent is set by it and
  // cleared at the next edge.
  bit rst_recent;  // simulation only
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_seen   <= 1'b1;
      rst_recent <= 1'b1;
    end else begin
      rst_recent <= 1'b0;
    end
  end

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen || rst_recent);

  // A count exists only with a pending kind; it never falls without a launch; no event is
  // both delivered and merged (a merged event's kind is already pending).
  a_count_needs_pending :
  assert property (merged_q != '0 |-> pend_q != '0);
  a_count_monotonic :
  assert property (!launch_o |=> merged_q >= $past(merged_q));
  a_merge_only_pending :
  assert property ((dup & ~pend_q) == '0);
  a_known :
  assert property (!$isunknown({evt_i, ready_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
