// sp_chk_gnt_lat: flags a request whose wait reaches the grant-latency limit L, once. The wait
// count this cycle would have is registered a cycle early, so the E stage compares two flops
// (that count and the active L) and never waits for the commit decision of the cycle.

module sp_chk_gnt_lat
  import survey_probe_pkg::*;
#(
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_i,
    input  logic        gnt_i,
    input  logic [15:0] limit_i,
    output logic        fault_o
);

  // The count stops at MAX_GNT_LAT + 1, above every legal L, so a wait that passed its limit
  // (a commit lowered L under it) can never reach another one.
  localparam int unsigned WaitW = $clog2(MAX_GNT_LAT + 2);
  localparam logic [WaitW-1:0] WaitCap = WaitW'(MAX_GNT_LAT + 1);
  // One bit wider than both the count and the 16-bit limit field: no operand needs a
  // same-width cast at any MAX_GNT_LAT.
  localparam int unsigned CmpW = ((WaitW > 16) ? WaitW : 16) + 1;

  logic             waiting;
  logic [WaitW-1:0] wait_if_q;
  logic [WaitW-1:0] wait_if_d;
  logic             at_limit;
  logic             faulted_q;
  logic             faulted_d;

  // wait_if_q is the wait count W of this cycle if it waits: the previous W plus one.
  assign waiting  = req_i && !gnt_i;
  assign at_limit = (CmpW'(wait_if_q) == CmpW'(limit_i));
  assign fault_o  = waiting && !faulted_q && at_limit;

  always_comb begin
    wait_if_d = WaitW'(1);
    if (waiting && (wait_if_q != WaitCap)) begin
      wait_if_d = wait_if_q + WaitW'(1);
    end else if (waiting) begin
      wait_if_d = WaitCap;
    end
  end

  // Once per wait: a wait that has faulted stays quiet until it ends, even if a commit raises L
  // above its count.
  assign faulted_d = waiting && (faulted_q || fault_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_if_q <= WaitW'(1);
      faulted_q <= 1'b0;
    end else begin
      wait_if_q <= wait_if_d;
      faulted_q <= faulted_d;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Reference wait count W, kept the plain way: consecutive ungranted cycles with req high,
  // this one included, stopping at MAX_GNT_LAT + 1.
  logic [WaitW-1:0] ref_wait_q;
  logic [WaitW-1:0] ref_wait;
  assign ref_wait = !waiting ? '0 : (ref_wait_q == WaitCap) ? WaitCap : ref_wait_q + WaitW'(1);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wait_q <= '0;
    end else begin
      ref_wait_q <= ref_wait;
    end
  end

  // The registered candidate is the reference count of the cycle whenever the cycle waits.
  a_candidate_is_count :
  assert property (waiting |-> wait_if_q == ref_wait);
  a_count_bounded :
  assert property ((wait_if_q >= WaitW'(1)) && (wait_if_q <= WaitCap));

  // The fault is the rule itself: W equals this cycle's L, for the first time in this wait.
  a_fault_exact :
  assert property (fault_o == (waiting && !faulted_q && (CmpW'(ref_wait) == CmpW'(limit_i))));
  a_fault_once :
  assert property (faulted_q |-> !fault_o);
  a_faulted_tracks :
  assert property (fault_o |=> faulted_q);
  a_faulted_needs_wait :
  assert property (!waiting |=> !faulted_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
