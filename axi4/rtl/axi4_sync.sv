// axi4_sync: synchronisation of the AXI4 checker bank's trackers after the block's own reset.
// The block may be reset while the watched interface is busy, so the trackers start
// unsynchronised: they take nothing until the watched reset or a SYNC command says the
// interface is empty. Counts the W, B and R beats seen meanwhile, which no tracker can place.

module axi4_sync
  import cmn_pkg::*;
(
    input  logic                 clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                 aresetn_i,
    input  logic                 sync_i,
    input  logic                 w_hs_i,
    input  logic                 b_hs_i,
    input  logic                 r_hs_i,
    input  logic                 clear_i,
    output logic                 unsync_o,
    output logic [CMN_EVT_W-1:0] count_o
);

  localparam int unsigned IncW = 2;  // up to one beat per channel a cycle
  localparam logic [CMN_EVT_W-1:0] CountMax = '1;

  logic                 unsync_q;
  logic [     IncW-1:0] inc_e;
  logic [     IncW-1:0] inc_w_q;  // E/W register: this E cycle's unplaced beats
  logic [CMN_EVT_W-1:0] count_q;
  logic [  CMN_EVT_W:0] count_sum;
  logic [CMN_EVT_W-1:0] count_d;

  assign inc_e = unsync_q ? IncW'(w_hs_i) + IncW'(b_hs_i) + IncW'(r_hs_i) : '0;

  // The add is in W, on the registered count, as the fault counters are; the carry out is the
  // saturation.
  assign count_sum = {1'b0, count_q} + (CMN_EVT_W + 1)'(inc_w_q);
  assign count_d = clear_i ? CMN_EVT_W'(inc_w_q) :
      (count_sum[CMN_EVT_W] ? CountMax : count_sum[CMN_EVT_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsync_q <= 1'b1;
      inc_w_q  <= '0;
      count_q  <= '0;
    end else begin
      // The watched reset empties the interface; SYNC is software's word that it is empty.
      if (!aresetn_i || sync_i) begin
        unsync_q <= 1'b0;
      end
      inc_w_q <= inc_e;
      count_q <= count_d;
    end
  end

  assign unsync_o = unsync_q;
  assign count_o  = count_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // Once synchronised, only the block's reset makes the trackers unsynchronised again.
  a_sync_stays :
  assert property (!unsync_q |=> !unsync_q);
  // The counter only moves while beats are counted, and never wraps.
  a_count_hold :
  assert property (!clear_i && inc_w_q == '0 |=> $stable(count_q));
  a_count_no_wrap :
  assert property (!clear_i && count_q == CountMax |=> count_q == CountMax);
  a_count_only_unsync :
  assert property (!unsync_q |-> inc_e == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
