// xtrig_port_out_ftop: proof harness of an asynchronous port's output as the matrix builds it:
// the reset bridge and one output with its one-shot, delay, pending bit, out crossing (its
// matrix end cleared by "not port up") and pulse flop. Both clocks, the requests and the
// configuration fields are free; both resets start asserted. The task "clean" keeps them
// released after the start; "resets" leaves the port reset free.

module xtrig_port_out_ftop
  import xtrig_pkg::*;
#(
    parameter bit FREE_RESETS = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  port_clk_i,
    input logic                  port_rst_ni,
    input logic                  req_i,
    input logic [XT_DELAY_W-1:0] delay_i,
    input logic                  oneshot_i,
    input logic                  rearm_i
);

  logic       prst_n;
  logic       port_up;
  logic       trig;
  logic       spent;
  logic       fired;
  logic [1:0] merged;

  xtrig_port_rst u_rst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .port_clk_i (port_clk_i),
      .port_rst_ni(port_rst_ni),
      .prst_no    (prst_n),
      .port_up_o  (port_up)
  );

  xtrig_out #(
      .ASYNC(1'b1)
  ) u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(port_clk_i),
      .prst_ni   (prst_n),
      .port_up_i (port_up),
      .req_i     (req_i),
      .delay_i   (delay_i),
      .oneshot_i (oneshot_i),
      .rearm_i   (rearm_i),
      .trig_o    (trig),
      .spent_o   (spent),
      .fired_o   (fired),
      .merged_o  (merged)
  );

  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni && !port_rst_ni);
    end else begin
      assume (rst_ni);
      if (!FREE_RESETS) assume (port_rst_ni);
    end
    // The active copy never holds a DELAY above 255 (xtrig_map proves it).
    assume (delay_i <= XT_DELAY_W'(XT_DELAY_MAX));
  end

  // Reachability: a pulse at the port, and a merge into the pending output.
  always_comb begin
    cover (trig);
    cover (merged == 2'd1 && !u_out.merge_busy);
  end

endmodule

// The crossing's and the output's properties (the benches bind them through xtrig_binds.sv).
bind cmn_hs_cross xtrig_hs_props #(.DATA_W(DATA_W)) u_hs_props (.*);
bind xtrig_out xtrig_out_props #(.ASYNC(ASYNC)) u_out_props (.*);
