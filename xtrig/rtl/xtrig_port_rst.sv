// xtrig_port_rst: reset bridge of one asynchronous port: the port-domain reset (asserted by the
// matrix or the port reset, released on the port clock) and the port-up level in clk_i, a
// synchronous signal that sees a port reset pulse of any width.

module xtrig_port_rst (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic port_clk_i,
    input  logic port_rst_ni,
    output logic prst_no,
    output logic port_up_o
);

  // Either reset clears the port's domain; the AND is the reset tree's, not the logic's.
  logic port_domain_rst_n;
  logic port_rst_caught;

  assign port_domain_rst_n = rst_ni && port_rst_ni;

  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_prst (
      .clk_i (port_clk_i),
      .rst_ni(port_domain_rst_n),
      .d_i   (1'b1),
      .q_o   (prst_no)
  );

  // The first synchronizer is cleared at once by the port reset, so a short pulse is held
  // until the second clk_i edge after it ends; the second makes the level synchronous.
  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_up_catch (
      .clk_i (clk_i),
      .rst_ni(port_rst_ni),
      .d_i   (1'b1),
      .q_o   (port_rst_caught)
  );

  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_up_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (port_rst_caught),
      .q_o   (port_up_o)
  );

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  // The port is up only while its reset is released (two edges of latency in clk_i).
  a_up_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) !$isunknown(port_up_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
