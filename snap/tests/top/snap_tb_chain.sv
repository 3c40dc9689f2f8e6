// snap_tb_chain: a chain built by hand for the bench: snap_ctrl with the expected tables, and
// PHYS_N snap_seg instances with their own widths and ids, listed from the tail (entry 0 drives
// the controller's tail), each watching its own consecutive slice of data_i.

module snap_tb_chain #(
    parameter int unsigned            SEGMENTS   = 5,
    parameter int unsigned            CHAIN_W    = 4,
    parameter snap_pkg::snap_w_tab_t  SEG_W_TAB  = snap_pkg::snap_uniform_w(10'd8),
    parameter snap_pkg::snap_id_tab_t SEG_ID_TAB = snap_pkg::snap_default_ids(),
    parameter int unsigned            SNAP_WORDS = 64,
    parameter int unsigned            PHYS_N     = 5,
    parameter snap_pkg::snap_w_tab_t  PHYS_W     = snap_pkg::snap_uniform_w(10'd8),
    parameter snap_pkg::snap_id_tab_t PHYS_ID    = snap_pkg::snap_default_ids(),
    parameter int unsigned            DATA_W     = 40
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // A chain built with fewer segments leaves the slices of the missing ones unread.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  [DATA_W-1:0] data_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               trig_i,
    input  cmn_pkg::cmn_slv_req_t              slv_req_i,
    output logic                               slv_gnt_o,
    output cmn_pkg::cmn_slv_rsp_t              slv_rsp_o,
    output logic                               trig_o,
    output logic                               fault_o,
    output logic                               irq_o
);

  function automatic int unsigned tb_offset(int unsigned seg);
    int unsigned offset = 0;
    for (int unsigned k = 0; k < seg; k++) offset += int'(PHYS_W[k]);
    return offset;
  endfunction

  snap_pkg::snap_ctl_t               ctl [PHYS_N+1];
  logic                [CHAIN_W-1:0] beat[PHYS_N+1];

  // Link k is the input of physical segment k - 1 ... link PHYS_N is the controller's head;
  // link 0 is the controller's tail.
  snap_ctrl #(
      .SEGMENTS  (SEGMENTS),
      .CHAIN_W   (CHAIN_W),
      .SEG_W_TAB (SEG_W_TAB),
      .SEG_ID_TAB(SEG_ID_TAB),
      .SNAP_WORDS(SNAP_WORDS)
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
      .chain_ctl_o (ctl[PHYS_N]),
      .chain_head_o(beat[PHYS_N]),
      .chain_ctl_i (ctl[0]),
      .chain_tail_i(beat[0])
  );

  for (genvar k = 0; k < PHYS_N; k++) begin : gen_seg
    localparam int unsigned Width = int'(PHYS_W[k]);
    localparam int unsigned Offset = tb_offset(k);
    snap_seg #(
        .CHAIN_W(CHAIN_W),
        .SEG_W  (Width),
        .SEG_ID (PHYS_ID[k])
    ) u_seg (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .data_i (data_i[Offset+:Width]),
        .ctl_i  (ctl[k+1]),
        .chain_i(beat[k+1]),
        .ctl_o  (ctl[k]),
        .chain_o(beat[k])
    );
  end

endmodule
