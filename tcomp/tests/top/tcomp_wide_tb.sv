// tcomp_wide_tb: bench harness of trace_comp with a second field table (five fields, a 64-bit
// literal field, 123-bit record) whose longest record token needs 256-bit words.

module tcomp_wide_tb #(
    parameter int unsigned RING_WORDS = 16,
    parameter bit          AUTO_ARM   = 1'b1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [                          123-1:0] rec_i,
    input  logic                                     rec_valid_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  typedef logic [122:0] wide_rec_t;

  function automatic tcomp_pkg::tc_field_tab_t wide_fields();
    tcomp_pkg::tc_field_tab_t tab;
    tab = '0;
    tab[0] = tcomp_pkg::tc_field(2, 1'b0, 0);
    tab[1] = tcomp_pkg::tc_field(24, 1'b1, 4);
    tab[2] = tcomp_pkg::tc_field(64, 1'b0, 0);
    tab[3] = tcomp_pkg::tc_field(32, 1'b1, 12);
    tab[4] = tcomp_pkg::tc_field(1, 1'b0, 0);
    return tab;
  endfunction

  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  trace_comp #(
      .rec_t     (wide_rec_t),
      .RECORD_W  (123),
      .NUM_FIELDS(5),
      .FIELDS    (wide_fields()),
      .RING_WORDS(RING_WORDS),
      .AUTO_ARM  (AUTO_ARM)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_i      (rec_i),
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
