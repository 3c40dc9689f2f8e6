// snap_chain: layout top of the state snapshot chain: the controller and SEGMENTS segments
// built from the width and id tables, linked from the controller's head through segment
// SEGMENTS-1 down to segment 0 and back; data_i holds every segment's watched registers.

module snap_chain
  import cmn_pkg::*;
  import snap_pkg::*;
#(
    parameter  int unsigned  SEGMENTS   = SNAP_SEGMENTS,
    parameter  int unsigned  CHAIN_W    = SNAP_CHAIN_W,
    parameter  int unsigned  SEG_W      = SNAP_SEG_W,
    parameter  snap_w_tab_t  SEG_W_TAB  = snap_uniform_w(SNAP_SEGW_W'(SEG_W)),
    parameter  snap_id_tab_t SEG_ID_TAB = snap_default_ids(),
    parameter  int unsigned  SNAP_WORDS = SNAP_DEF_WORDS,
    localparam int unsigned  TotalW     = snap_total_w(SEG_W_TAB, SEGMENTS),
    parameter  type          slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type          slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [TotalW-1:0] data_i,
    input  logic                  trig_i,
    input  slv_req_t              slv_req_i,
    output logic                  slv_gnt_o,
    output slv_rsp_t              slv_rsp_o,
    output logic                  trig_o,
    output logic                  fault_o,
    output logic                  irq_o
);

  // Link k runs from position k to position k+1: link 0 leaves the controller, link SEGMENTS
  // returns to it; segment i sits at position SEGMENTS-1-i.
  snap_ctl_t [SEGMENTS:0]              link_ctl;
  logic      [SEGMENTS:0][CHAIN_W-1:0] link_chain;

  snap_ctrl #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (SEG_W_TAB),
      .SEG_ID_TAB(SEG_ID_TAB),
      .SNAP_WORDS(SNAP_WORDS),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .slv_req_i   (slv_req_i),
      .slv_gnt_o   (slv_gnt_o),
      .slv_rsp_o   (slv_rsp_o),
      .trig_o      (trig_o),
      .fault_o     (fault_o),
      .irq_o       (irq_o),
      .chain_ctl_o (link_ctl[0]),
      .chain_head_o(link_chain[0]),
      .chain_ctl_i (link_ctl[SEGMENTS]),
      .chain_tail_i(link_chain[SEGMENTS])
  );

  for (genvar pos = 0; pos < SEGMENTS; pos++) begin : gen_seg
    localparam int unsigned Seg = SEGMENTS - 1 - pos;
    localparam int unsigned SegW = int'(SEG_W_TAB[Seg]);
    localparam int unsigned Offset = snap_offset(SEG_W_TAB, Seg);

    snap_seg #(
        .CHAIN_W(CHAIN_W),
        .SEG_W  (SegW),
        .SEG_ID (SEG_ID_TAB[Seg])
    ) u_seg (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .data_i (data_i[Offset+:SegW]),
        .ctl_i  (link_ctl[pos]),
        .chain_i(link_chain[pos]),
        .ctl_o  (link_ctl[pos+1]),
        .chain_o(link_chain[pos+1])
    );
  end

endmodule
