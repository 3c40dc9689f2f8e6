// xtrig_top_tb: bench harness of xtrig_matrix: one scalar clock input per port (so that the
// bench drives each clock on its own), the register port structs of the common package, every
// port flattened.

module xtrig_top_tb #(
    parameter  int unsigned        PORTS      = 4,
    parameter  int unsigned        CHANNELS   = 4,
    parameter  int unsigned        EXT_IN     = 1,
    parameter  int unsigned        EXT_OUT    = 1,
    parameter  logic        [15:0] PORT_ASYNC = 16'h000C,
    parameter  int unsigned        LOG_DEPTH  = 32,
    localparam int unsigned        ExtInW     = (EXT_IN > 0) ? EXT_IN : 1,
    localparam int unsigned        ExtOutW    = (EXT_OUT > 0) ? EXT_OUT : 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     pclk0_i,
    input  logic                                     pclk1_i,
    input  logic                                     pclk2_i,
    input  logic                                     pclk3_i,
    input  logic                                     pclk4_i,
    input  logic                                     pclk5_i,
    input  logic                                     pclk6_i,
    input  logic                                     pclk7_i,
    input  logic                                     pclk8_i,
    input  logic                                     pclk9_i,
    input  logic                                     pclk10_i,
    input  logic                                     pclk11_i,
    input  logic                                     pclk12_i,
    input  logic                                     pclk13_i,
    input  logic                                     pclk14_i,
    input  logic                                     pclk15_i,
    input  logic [                        PORTS-1:0] port_rst_ni,
    input  logic [                        PORTS-1:0] port_trig_i,
    input  logic [                        PORTS-1:0] port_fault_i,
    output logic [                        PORTS-1:0] port_trig_o,
    input  logic [                       ExtInW-1:0] ext_i,
    output logic [                      ExtOutW-1:0] ext_o,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  logic [15:0] port_clks;
  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  assign port_clks = {
    pclk15_i,
    pclk14_i,
    pclk13_i,
    pclk12_i,
    pclk11_i,
    pclk10_i,
    pclk9_i,
    pclk8_i,
    pclk7_i,
    pclk6_i,
    pclk5_i,
    pclk4_i,
    pclk3_i,
    pclk2_i,
    pclk1_i,
    pclk0_i
  };

  xtrig_matrix #(
      .PORTS     (PORTS),
      .CHANNELS  (CHANNELS),
      .EXT_IN    (EXT_IN),
      .EXT_OUT   (EXT_OUT),
      .PORT_ASYNC(PORT_ASYNC),
      .LOG_DEPTH (LOG_DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .port_clk_i  (port_clks[PORTS-1:0]),
      .port_rst_ni (port_rst_ni),
      .port_trig_i (port_trig_i),
      .port_fault_i(port_fault_i),
      .port_trig_o (port_trig_o),
      .ext_i       (ext_i),
      .ext_o       (ext_o),
      .slv_req_i   (cmn_pkg::cmn_slv_req_t'(slv_req_i)),
      .slv_gnt_o   (slv_gnt_o),
      .slv_rsp_o   (slv_rsp),
      .fault_o     (fault_o),
      .irq_o       (irq_o)
  );

  assign slv_rsp_o = slv_rsp;

endmodule
