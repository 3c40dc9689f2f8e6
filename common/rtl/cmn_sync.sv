// cmn_sync: two-flop synchronizer, the one place in the project where a flop samples a signal
// from another clock domain. One bit per instance. With d_i tied high and an asynchronous
// reset on rst_ni it is a reset synchronizer: q_o falls with the reset, rises two edges later.

module cmn_sync #(
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic d_i,
    output logic q_o
);

  // meta_q may go metastable; only sync_q, a full cycle later, is used.
  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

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

  // Out of reset the output is always a known level (an unknown input is a bench fault).
  a_output_known :
  assert property (!$isunknown(sync_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
