// xtrig_port_in_ftop: proof harness of an asynchronous port's front end as the matrix builds
// it: the reset bridge and the front end with its merge and in crossing, the matrix end
// cleared by "not port up". Both clocks and both pins are free; both resets start asserted.
// The task "clean" keeps them released after the start; "resets" leaves the port reset free.

module xtrig_port_in_ftop
  import xtrig_pkg::*;
#(
    parameter bit FREE_RESETS = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_clk_i,
    input logic port_rst_ni,
    input logic trig_i,
    input logic fault_i
);

  logic                  prst_n;
  logic                  port_up;
  logic [  XT_KINDS-1:0] evt;
  logic [XT_MERGE_W-1:0] merged;

  xtrig_port_rst u_rst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .port_clk_i (port_clk_i),
      .port_rst_ni(port_rst_ni),
      .prst_no    (prst_n),
      .port_up_o  (port_up)
  );

  xtrig_port_in #(
      .ASYNC(1'b1)
  ) u_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(port_clk_i),
      .prst_ni   (prst_n),
      .port_clr_i(!port_up),
      .trig_i    (trig_i),
      .fault_i   (fault_i),
      .evt_o     (evt),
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
  end

  // Reachability: a delivery with a merged count.
  always_comb begin
    cover (evt != '0);
    cover (merged != '0);
  end

endmodule

// The crossing's and the front end's properties; the merge's are proved on its own
// (xtrig_merge_ftop). The benches bind all of them through xtrig_binds.sv.
bind cmn_hs_cross xtrig_hs_props #(.DATA_W(DATA_W)) u_hs_props (.*);
bind xtrig_port_in xtrig_port_in_props #(.ASYNC(ASYNC)) u_port_in_props (.*);
