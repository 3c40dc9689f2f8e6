// tcomp_top_tb: bench harness of trace_comp with the default record and field table; the
// record and the register port structs flattened for the bench.

module tcomp_top_tb #(
    parameter int unsigned RING_WORDS = 1024,
    parameter bit          AUTO_ARM   = 1'b1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [   tcomp_pkg::TC_DEF_RECORD_W-1:0] rec_i,
    input  logic                                     rec_valid_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  trace_comp #(
      .RING_WORDS(RING_WORDS),
      .AUTO_ARM  (AUTO_ARM)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_i      (tcomp_pkg::tc_rec_t'(rec_i)),
      .rec_valid_i(rec_valid_i),
      .trig_i     (trig_i),
      .slv_req_i  (cmn_pkg::cmn_slv_req_t'(slv_req_i)),
      .slv_gnt_o  (slv_gnt_o),
      .slv_rsp_o  (slv_rsp),
      .trig_o     (trig_o),
      .fault_o    (fault_o),
      .irq_o      (irq_o)
  );

  assign slv_rsp_o = slv_rsp;

endmodule
