// sp_chk_gnt_lat: flags a request whose wait reaches the grant-latency limit L, once. The flag
// "the next ungranted cycle is the L-th" is computed a cycle early from the next wait count and
// the next configuration's L, so the fault in the E stage is a single AND.

module sp_chk_gnt_lat
  import survey_probe_pkg::*;
#(
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_i,
    input  logic        gnt_i,
    input  logic [15:0] limit_next_i,
    output logic        fault_o
);

  // The wait count holds at least MAX_GNT_LAT + 1 and saturates at all ones, above any legal L.
  localparam int unsigned WaitW = $clog2(MAX_GNT_LAT + 2);
  localparam logic [WaitW-1:0] WaitMax = '1;
  // Reset state: no wait, and the reset configuration's L is MAX_GNT_LAT.
  localparam bit FlagReset = (MAX_GNT_LAT == 1);

  logic             waiting;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic [     16:0] wait_after_next;
  logic             limit_flag_q;
  logic             limit_flag_d;
  logic             faulted_q;
  logic             faulted_d;

  assign waiting = req_i && !gnt_i;
  assign fault_o = waiting && limit_flag_q;

  always_comb begin
    wait_d = '0;
    if (waiting) begin
      wait_d = (wait_q == WaitMax) ? WaitMax : wait_q + WaitW'(1);
    end
  end

  // Once per request: a saturated count never raises the flag, and neither does a request that
  // has already faulted (a commit may raise L above its wait after the fault).
  assign faulted_d = waiting && (faulted_q || fault_o);
  assign wait_after_next = 17'(wait_d) + 17'd1;
  assign limit_flag_d = (wait_d != WaitMax)
                     && !faulted_d
                     && (wait_after_next == {1'b0, limit_next_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      limit_flag_q <= FlagReset;
      faulted_q    <= 1'b0;
    end else begin
      wait_q       <= wait_d;
      limit_flag_q <= limit_flag_d;
      faulted_q    <= faulted_d;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The wait count restarts at every grant or idle cycle and counts ungranted cycles.
  a_wait_restarts :
  assert property (!waiting |=> wait_q == '0);
  a_wait_counts :
  assert property ((waiting && (wait_q != WaitMax)) |=> wait_q == $past(wait_q) + WaitW'(1));
  a_wait_saturates :
  assert property ((waiting && (wait_q == WaitMax)) |=> wait_q == WaitMax);

  // One fault per request: after a fault the request cannot fault again until it ends.
  a_fault_once :
  assert property (faulted_q |-> !fault_o);
  a_faulted_tracks :
  assert property (fault_o |=> faulted_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
