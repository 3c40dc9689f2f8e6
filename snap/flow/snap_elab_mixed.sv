// snap_elab_mixed: the snapshot chain with segments of mixed widths and ids, for the
// elaboration check of a width table other than the uniform default.

module snap_elab_mixed
  import snap_pkg::*;
#(
    parameter int unsigned CHAIN_W = SNAP_CHAIN_W,
    localparam int unsigned Segments = 6,
    localparam snap_w_tab_t WidthTab = {
      {(SNAP_MAX_SEGMENTS - Segments) {10'd1}}, 10'd33, 10'd512, 10'd32, 10'd7, 10'd64, 10'd1
    },
    localparam snap_id_tab_t IdTab = {
      {(SNAP_MAX_SEGMENTS - Segments) {8'd0}}, 8'hC5, 8'h42, 8'h17, 8'hA0, 8'h03, 8'h80
    },
    localparam int unsigned TotalW = snap_total_w(WidthTab, Segments)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                  [TotalW-1:0] data_i,
    input  logic                               trig_i,
    input  cmn_pkg::cmn_slv_req_t              slv_req_i,
    output logic                               slv_gnt_o,
    output cmn_pkg::cmn_slv_rsp_t              slv_rsp_o,
    output logic                               trig_o,
    output logic                               fault_o,
    output logic                               irq_o
);

  snap_chain #(
      .SEGMENTS  (Segments),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (WidthTab),
      .SEG_ID_TAB(IdTab)
  ) u_chain (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .data_i   (data_i),
      .trig_i   (trig_i),
      .slv_req_i(slv_req_i),
      .slv_gnt_o(slv_gnt_o),
      .slv_rsp_o(slv_rsp_o),
      .trig_o   (trig_o),
      .fault_o  (fault_o),
      .irq_o    (irq_o)
  );

endmodule
