// snap_broken_tb: bench harness of chains built on purpose against one expected table: the
// correct chain, one segment missing, two swapped, one resized within its record length, one
// resized beyond it, and one segment more at the head. variant_i picks the chain the register port, trig_i and outputs reach.

module snap_broken_tb #(
    localparam int unsigned Variants = 6,
    localparam int unsigned DataW    = 132
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [                              2:0] variant_i,
    input  logic [                        DataW-1:0] data_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  localparam int unsigned ExpW[5] = '{8, 40, 16, 24, 12};

  // Physical segments from the tail: expected segment of each place and its built width.
  function automatic int unsigned tb_phys_n(int unsigned variant);
    return (variant == 1) ? 4 : ((variant == 5) ? 6 : 5);
  endfunction

  function automatic int unsigned tb_phys_seg(int unsigned variant, int unsigned place);
    int unsigned missing[4] = '{0, 1, 3, 4};
    int unsigned swapped[5] = '{0, 3, 2, 1, 4};
    if (variant == 1) return (place < 4) ? missing[place] : 0;
    if (variant == 2) return swapped[place];
    return (place < 5) ? place : 0;
  endfunction

  function automatic snap_pkg::snap_w_tab_t tb_phys_w(int unsigned variant);
    snap_pkg::snap_w_tab_t table_w = '0;
    for (int unsigned place = 0; place < tb_phys_n(variant); place++) begin
      table_w[place] = 10'(ExpW[tb_phys_seg(variant, place)]);
    end
    if (variant == 3) table_w[2] = 10'd20;
    if (variant == 4) table_w[2] = 10'd48;
    if (variant == 5) table_w[5] = 10'd20;
    return table_w;
  endfunction

  function automatic snap_pkg::snap_id_tab_t tb_phys_id(int unsigned variant);
    snap_pkg::snap_id_tab_t table_id = '0;
    for (int unsigned place = 0; place < tb_phys_n(variant); place++) begin
      table_id[place] = 8'('h31 + tb_phys_seg(variant, place));
    end
    if (variant == 5) table_id[5] = 8'h3F;
    return table_id;
  endfunction

  localparam snap_pkg::snap_w_tab_t ExpWTab = tb_phys_w(0);
  localparam snap_pkg::snap_id_tab_t ExpIdTab = tb_phys_id(0);

  cmn_pkg::cmn_slv_req_t slv_req;
  cmn_pkg::cmn_slv_rsp_t rsp     [Variants];
  logic                  gnt     [Variants];
  logic                  trig    [Variants];
  logic                  fault   [Variants];
  logic                  irq     [Variants];

  assign slv_req = cmn_pkg::cmn_slv_req_t'(slv_req_i);

  for (genvar variant = 0; variant < Variants; variant++) begin : gen_variant
    cmn_pkg::cmn_slv_req_t req;
    always_comb begin
      req = slv_req;
      req.req = slv_req.req && (variant_i == 3'(variant));
    end
    snap_tb_chain #(
        .SEGMENTS  (5),
        .CHAIN_W   (4),
        .SEG_W_TAB (ExpWTab),
        .SEG_ID_TAB(ExpIdTab),
        .SNAP_WORDS(64),
        .PHYS_N    (tb_phys_n(variant)),
        .PHYS_W    (tb_phys_w(variant)),
        .PHYS_ID   (tb_phys_id(variant)),
        .DATA_W    (DataW)
    ) u_chain (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .data_i   (data_i),
        .trig_i   (trig_i && (variant_i == 3'(variant))),
        .slv_req_i(req),
        .slv_gnt_o(gnt[variant]),
        .slv_rsp_o(rsp[variant]),
        .trig_o   (trig[variant]),
        .fault_o  (fault[variant]),
        .irq_o    (irq[variant])
    );
  end

  assign slv_gnt_o = gnt[variant_i];
  assign slv_rsp_o = rsp[variant_i];
  assign trig_o    = trig[variant_i];
  assign fault_o   = fault[variant_i];
  assign irq_o     = irq[variant_i];

endmodule
