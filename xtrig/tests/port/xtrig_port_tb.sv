// xtrig_port_tb: bench harness of the port front ends: the reset bridge, the input side and
// the output side of one async port (its own clock), and of one same-clock port.

module xtrig_port_tb
  import xtrig_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  pclk_i,
    input  logic                  port_rst_ni,
    output logic                  prst_no,
    output logic                  port_up_o,
    input  logic                  trig_a_i,
    input  logic                  fault_a_i,
    output logic [  XT_KINDS-1:0] evt_a_o,
    output logic [XT_MERGE_W-1:0] merged_a_o,
    input  logic                  trig_s_i,
    input  logic                  fault_s_i,
    output logic [  XT_KINDS-1:0] evt_s_o,
    output logic [XT_MERGE_W-1:0] merged_s_o,
    input  logic                  rearm_i,
    input  logic                  req_a_i,
    input  logic [XT_DELAY_W-1:0] delay_a_i,
    input  logic                  oneshot_a_i,
    output logic                  trig_a_o,
    output logic                  spent_a_o,
    output logic                  fired_a_o,
    output logic [           1:0] out_merged_a_o,
    input  logic                  req_s_i,
    input  logic [XT_DELAY_W-1:0] delay_s_i,
    input  logic                  oneshot_s_i,
    output logic                  trig_s_o,
    output logic                  spent_s_o,
    output logic                  fired_s_o,
    output logic [           1:0] out_merged_s_o
);

  xtrig_port_rst u_rst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .port_clk_i (pclk_i),
      .port_rst_ni(port_rst_ni),
      .prst_no    (prst_no),
      .port_up_o  (port_up_o)
  );

  xtrig_port_in #(
      .ASYNC(1'b1)
  ) u_in_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(pclk_i),
      .prst_ni   (prst_no),
      .port_clr_i(!port_up_o),
      .trig_i    (trig_a_i),
      .fault_i   (fault_a_i),
      .evt_o     (evt_a_o),
      .merged_o  (merged_a_o)
  );

  xtrig_port_in #(
      .ASYNC(1'b0)
  ) u_in_s (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(1'b0),
      .prst_ni   (1'b1),
      .port_clr_i(1'b0),
      .trig_i    (trig_s_i),
      .fault_i   (fault_s_i),
      .evt_o     (evt_s_o),
      .merged_o  (merged_s_o)
  );

  xtrig_out #(
      .ASYNC(1'b1)
  ) u_out_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(pclk_i),
      .prst_ni   (prst_no),
      .port_up_i (port_up_o),
      .req_i     (req_a_i),
      .delay_i   (delay_a_i),
      .oneshot_i (oneshot_a_i),
      .rearm_i   (rearm_i),
      .trig_o    (trig_a_o),
      .spent_o   (spent_a_o),
      .fired_o   (fired_a_o),
      .merged_o  (out_merged_a_o)
  );

  xtrig_out #(
      .ASYNC(1'b0)
  ) u_out_s (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_clk_i(1'b0),
      .prst_ni   (1'b1),
      .port_up_i (1'b1),
      .req_i     (req_s_i),
      .delay_i   (delay_s_i),
      .oneshot_i (oneshot_s_i),
      .rearm_i   (rearm_i),
      .trig_o    (trig_s_o),
      .spent_o   (spent_s_o),
      .fired_o   (fired_s_o),
      .merged_o  (out_merged_s_o)
  );

endmodule
