// xtrig_merge_props: the merge in front of an in crossing, against a per-kind count of the
// events since the last launch: the transfer carries kind X exactly when an event of kind X came
// since the last launch (the delivered one), and its count is every further event (the merged
// ones, saturating at the count's top); an offered transfer goes at the first ready cycle. Bound
// into xtrig_evt_merge; immediate assertions for the proof (FORMAL), concurrent in simulation.

// The reference flops and some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module xtrig_merge_props #(
    parameter int unsigned KINDS   = 2,
    parameter int unsigned COUNT_W = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [  KINDS-1:0] evt_i,
    input logic               ready_i,
    input logic               launch_o,
    input logic [  KINDS-1:0] kinds_o,
    input logic [COUNT_W-1:0] count_o,
    input logic [  KINDS-1:0] pend_q,
    input logic [COUNT_W-1:0] merged_q
);

  localparam int unsigned NW = COUNT_W + 1;  // a kind's count saturates at 2**COUNT_W
  localparam int unsigned SumW = COUNT_W + 1 + $clog2(KINDS + 1);
  localparam logic [NW-1:0] NMax = NW'(1) << COUNT_W;
  localparam logic [COUNT_W-1:0] CountMax = '1;

  bit rst_seen = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
    else rst_seen <= rst_seen;
  end

  // Events of each kind since the last launch, before this cycle's and with them.
  logic [  KINDS-1:0][NW-1:0] seen_q;
  logic [  KINDS-1:0][NW-1:0] seen_now;
  logic [   SumW-1:0]         extra_before;
  logic [   SumW-1:0]         extra_now;
  logic [COUNT_W-1:0]         ref_count_before;
  logic [COUNT_W-1:0]         ref_count_now;

  always_comb begin
    extra_before = '0;
    extra_now    = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      seen_now[kind] = (seen_q[kind] == NMax) ? NMax : seen_q[kind] + NW'(evt_i[kind]);
      if (seen_q[kind] != '0) extra_before = extra_before + SumW'(seen_q[kind] - NW'(1));
      if (seen_now[kind] != '0) extra_now = extra_now + SumW'(seen_now[kind] - NW'(1));
    end
    ref_count_before = (extra_before > SumW'(CountMax)) ? CountMax : extra_before[COUNT_W-1:0];
    ref_count_now    = (extra_now > SumW'(CountMax)) ? CountMax : extra_now[COUNT_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (launch_o) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_now;
    end
  end

  logic [KINDS-1:0] ref_kinds_now;
  logic [KINDS-1:0] ref_pend;
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      ref_kinds_now[kind] = seen_now[kind] != '0;
      ref_pend[kind]      = seen_q[kind] != '0;
    end
  end

  logic p_kinds;  // kind X travels exactly when one or more events of kind X came
  logic p_count;  // every event beyond the first of its kind is one unit of the count
  logic p_launch;  // an offered transfer goes at the first ready cycle
  logic p_pend;  // the pending kinds and the count held, against the same reference
  logic p_merged;
  logic p_seen_range;  // the reference's own bound

  always_comb begin
    p_seen_range = 1'b1;
    for (int kind = 0; kind < KINDS; kind++) begin
      p_seen_range = p_seen_range && (seen_q[kind] <= NMax);
    end
  end

  assign p_kinds  = kinds_o == ref_kinds_now;
  assign p_count  = count_o == ref_count_now;
  assign p_launch = launch_o == (ready_i && (ref_kinds_now != '0));
  assign p_pend   = pend_q == ref_pend;
  assign p_merged = merged_q == ref_count_before;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && rst_seen) begin
      assert (p_kinds);
      assert (p_count);
      assert (p_launch);
      assert (p_pend);
      assert (p_merged);
    end
    assert (p_seen_range);
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);
  // Random initial state may meet the first edge before the reset: from the second edge on.
  a_merge_kinds :
  assert property (##1 p_kinds);
  a_merge_count :
  assert property (##1 p_count);
  a_merge_launch :
  assert property (##1 p_launch);
  a_merge_pend :
  assert property (##1 p_pend);
  a_merge_merged :
  assert property (##1 p_merged);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
