// xtrig_port_rst: reset bridge of one asynchronous port: the port-up level in clk_i, a
// synchronous signal that sees a port reset pulse of any width, and the port-domain reset,
// asserted by the matrix or the port reset and released on the port clock only once the clk_i
// end of the port's crossings has been cleared.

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
  logic release_rst_n;
  logic release_q;

  assign port_domain_rst_n = rst_ni && port_rst_ni;

  // The port domain leaves reset only after release_q has risen, and release_q rises only at a
  // clk_i edge that finds the port down, that is once the clear of the crossings' clk_i end
  // (not port_up) is in force. Without this, a short port reset on a fast port clock lets the
  // port side launch before the clear; the clear then acknowledges the transfer unseen and
  // the event is lost without a count. Its reset releases on clk_i (both terms do).
  assign release_rst_n = rst_ni && port_rst_caught;

  always_ff @(posedge clk_i or negedge release_rst_n) begin
    if (!release_rst_n) begin
      release_q <= 1'b0;
    end else if (!port_up_o) begin
      release_q <= 1'b1;
    end
  end

  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_prst (
      .clk_i (port_clk_i),
      .rst_ni(port_domain_rst_n),
      .d_i   (release_q),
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
  // The release is given only while or after the port is seen down: never while it is up and
  // the release is still low.
  a_release_after_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen)
                   !release_q && port_up_o |=> !release_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
