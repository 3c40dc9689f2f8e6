// snap_top_tb: bench harness of the layout top snap_chain: the segment tables of a build
// (uniform, or one of two mixed-width sets), the register port structs flattened.

module snap_top_tb #(
    parameter  int unsigned SEGMENTS   = 16,
    parameter  int unsigned CHAIN_W    = 8,
    parameter  int unsigned SEG_W      = 64,
    parameter  int unsigned SNAP_WORDS = 1024,
    parameter  int unsigned TABLE      = 0,
    localparam int unsigned TotalW     = tb_total_w()
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [                       TotalW-1:0] data_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  // Mixed set 1: five segments at CHAIN_W 1; mixed set 2: six segments at CHAIN_W 32.
  function automatic int unsigned tb_width(int unsigned seg);
    int unsigned mixed1[5] = '{1, 33, 64, 7, 100};
    int unsigned mixed2[6] = '{512, 5, 32, 31, 96, 1};
    if (TABLE == 1) return (seg < 5) ? mixed1[seg] : 1;
    if (TABLE == 2) return (seg < 6) ? mixed2[seg] : 1;
    return SEG_W;
  endfunction

  function automatic int unsigned tb_id(int unsigned seg);
    if (TABLE == 1) return 'h11 * (seg + 1);
    if (TABLE == 2) return 'hA0 + seg;
    return seg;
  endfunction

  function automatic int unsigned tb_total_w();
    int unsigned total = 0;
    for (int unsigned seg = 0; seg < SEGMENTS; seg++) total += tb_width(seg);
    return total;
  endfunction

  function automatic snap_pkg::snap_w_tab_t tb_w_tab();
    snap_pkg::snap_w_tab_t table_w = '0;
    for (int unsigned seg = 0; seg < 32; seg++) table_w[seg] = 10'(tb_width(seg));
    return table_w;
  endfunction

  function automatic snap_pkg::snap_id_tab_t tb_id_tab();
    snap_pkg::snap_id_tab_t table_id = '0;
    for (int unsigned seg = 0; seg < 32; seg++) table_id[seg] = 8'(tb_id(seg));
    return table_id;
  endfunction

  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  snap_chain #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W     (SEG_W),
      .SEG_W_TAB (tb_w_tab()),
      .SEG_ID_TAB(tb_id_tab()),
      .SNAP_WORDS(SNAP_WORDS)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .data_i   (data_i),
      .trig_i   (trig_i),
      .slv_req_i(cmn_pkg::cmn_slv_req_t'(slv_req_i)),
      .slv_gnt_o(slv_gnt_o),
      .slv_rsp_o(slv_rsp),
      .trig_o   (trig_o),
      .fault_o  (fault_o),
      .irq_o    (irq_o)
  );

  assign slv_rsp_o = slv_rsp;

endmodule
