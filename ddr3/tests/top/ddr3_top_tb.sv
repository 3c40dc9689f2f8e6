// ddr3_top_tb: bench harness of ddr3_timing_checker: the slot struct built from RANKS and ROW_W,
// the register port structs of the common package, every port flattened for the bench.

module ddr3_top_tb #(
    parameter int unsigned PHASES     = 2,
    parameter int unsigned RANKS      = 1,
    parameter int unsigned ROW_W      = 16,
    parameter int unsigned HIST_DEPTH = 64
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [     PHASES*(2*RANKS+6+ROW_W)-1:0] dfi_slot_i,
    input  logic                                     dfi_reset_n_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  typedef struct packed {
    logic [RANKS-1:0] cke;
    logic [RANKS-1:0] cs_n;
    logic             ras_n;
    logic             cas_n;
    logic             we_n;
    logic [2:0]       bank;
    logic [ROW_W-1:0] address;
  } tb_slot_t;

  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  ddr3_timing_checker #(
      .PHASES    (PHASES),
      .RANKS     (RANKS),
      .ROW_W     (ROW_W),
      .HIST_DEPTH(HIST_DEPTH),
      .slot_t    (tb_slot_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dfi_slot_i   (dfi_slot_i),
      .dfi_reset_n_i(dfi_reset_n_i),
      .trig_i       (trig_i),
      .slv_req_i    (cmn_pkg::cmn_slv_req_t'(slv_req_i)),
      .slv_gnt_o    (slv_gnt_o),
      .slv_rsp_o    (slv_rsp),
      .trig_o       (trig_o),
      .fault_o      (fault_o),
      .irq_o        (irq_o)
  );

  assign slv_rsp_o = slv_rsp;

endmodule
