// cmn_timebase: 64-bit free-running time base shared by the instruments of the project.
// Counts clk_i cycles from 0 after reset and wraps at 2**64; a load sets the value of the next
// cycle. One incrementer behind one flop stage, so time_o is a flop.

module cmn_timebase (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        load_i,
    input  logic [63:0] load_value_i,
    output logic [63:0] time_o
);

  logic [63:0] time_q;
  logic [63:0] time_d;

  // The load takes effect at once: the cycle after it carries the loaded value itself, and
  // counting goes on from there.
  assign time_d = load_i ? load_value_i : time_q + 64'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_d;
    end
  end

  assign time_o = time_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The time base increments by one every cycle unless loaded; a load gives its value.
  a_counts :
  assert property (!load_i |=> time_o == $past(time_o) + 64'd1);
  a_loads :
  assert property (load_i |=> time_o == $past(load_value_i));
  a_load_known :
  assert property (!$isunknown(load_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
