// snap_ctrl_tb: bench harness of snap_ctrl alone: by default four expected segments of 12, 40,
// 3 and 64 bits at CHAIN_W 4 on a 64-word memory (SEG_W > 0: SEGMENTS segments of SEG_W bits);
// the bench plays the chain on the chain ports.

module snap_ctrl_tb #(
    parameter  int unsigned SEGMENTS   = 4,
    parameter  int unsigned CHAIN_W    = 4,
    parameter  int unsigned SNAP_WORDS = 64,
    parameter  int unsigned SEG_W      = 0,
    localparam int unsigned ChainW     = CHAIN_W
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o,
    output logic [                             11:0] chain_ctl_o,
    output logic [                       ChainW-1:0] chain_head_o,
    input  logic [                             11:0] chain_ctl_i,
    input  logic [                       ChainW-1:0] chain_tail_i
);

  localparam int unsigned Widths[4] = '{12, 40, 3, 64};

  function automatic snap_pkg::snap_w_tab_t tb_w_tab();
    snap_pkg::snap_w_tab_t table_w = '0;
    for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
      table_w[seg] = 10'((SEG_W > 0) ? SEG_W : Widths[seg%4]);
    end
    return table_w;
  endfunction

  function automatic snap_pkg::snap_id_tab_t tb_id_tab();
    snap_pkg::snap_id_tab_t table_id = '0;
    for (int unsigned seg = 0; seg < SEGMENTS; seg++) table_id[seg] = 8'('h71 + seg);
    return table_id;
  endfunction

  cmn_pkg::cmn_slv_rsp_t slv_rsp;
  snap_pkg::snap_ctl_t   ctl_out;

  snap_ctrl #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (ChainW),
      .SEG_W_TAB (tb_w_tab()),
      .SEG_ID_TAB(tb_id_tab()),
      .SNAP_WORDS(SNAP_WORDS)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .slv_req_i   (cmn_pkg::cmn_slv_req_t'(slv_req_i)),
      .slv_gnt_o   (slv_gnt_o),
      .slv_rsp_o   (slv_rsp),
      .trig_o      (trig_o),
      .fault_o     (fault_o),
      .irq_o       (irq_o),
      .chain_ctl_o (ctl_out),
      .chain_head_o(chain_head_o),
      .chain_ctl_i (snap_pkg::snap_ctl_t'(chain_ctl_i)),
      .chain_tail_i(chain_tail_i)
  );

  assign slv_rsp_o   = slv_rsp;
  assign chain_ctl_o = ctl_out;

endmodule
