// axi4_top_tb: bench harness of axi4_checker: the channel structs built from the width
// parameters, the register port structs of the common package, every port flattened.

module axi4_top_tb #(
    parameter  int unsigned ID_W       = 4,
    parameter  int unsigned ADDR_W     = 32,
    parameter  int unsigned DATA_W     = 64,
    parameter  int unsigned USER_W     = 0,
    parameter  int unsigned MAX_RD     = 16,
    parameter  int unsigned MAX_WR     = 16,
    parameter  int unsigned EARLY_W    = 8,
    parameter  int unsigned HIST_DEPTH = 64,
    localparam int unsigned UW         = (USER_W > 0) ? USER_W : 1,
    localparam int unsigned AX_BITS    = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4 + UW,
    localparam int unsigned W_BITS     = DATA_W + DATA_W / 8 + 1 + UW,
    localparam int unsigned B_BITS     = ID_W + 2 + UW,
    localparam int unsigned R_BITS     = ID_W + DATA_W + 2 + 1 + UW
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     aresetn_i,
    input  logic [                      AX_BITS-1:0] aw_i,
    input  logic                                     awvalid_i,
    input  logic                                     awready_i,
    input  logic [                       W_BITS-1:0] w_i,
    input  logic                                     wvalid_i,
    input  logic                                     wready_i,
    input  logic [                       B_BITS-1:0] b_i,
    input  logic                                     bvalid_i,
    input  logic                                     bready_i,
    input  logic [                      AX_BITS-1:0] ar_i,
    input  logic                                     arvalid_i,
    input  logic                                     arready_i,
    input  logic [                       R_BITS-1:0] r_i,
    input  logic                                     rvalid_i,
    input  logic                                     rready_i,
    input  logic                                     trig_i,
    input  logic [$bits(cmn_pkg::cmn_slv_req_t)-1:0] slv_req_i,
    output logic                                     slv_gnt_o,
    output logic [$bits(cmn_pkg::cmn_slv_rsp_t)-1:0] slv_rsp_o,
    output logic                                     trig_o,
    output logic                                     fault_o,
    output logic                                     irq_o
);

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
    logic [3:0]        region;
    logic [UW-1:0]     user;
  } tb_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
    logic [UW-1:0]       user;
  } tb_w_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    logic [UW-1:0]   user;
  } tb_b_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
    logic [UW-1:0]     user;
  } tb_r_t;

  cmn_pkg::cmn_slv_rsp_t slv_rsp;

  axi4_checker #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .USER_W    (USER_W),
      .MAX_RD    (MAX_RD),
      .MAX_WR    (MAX_WR),
      .EARLY_W   (EARLY_W),
      .HIST_DEPTH(HIST_DEPTH),
      .aw_chan_t (tb_ax_t),
      .w_chan_t  (tb_w_t),
      .b_chan_t  (tb_b_t),
      .ar_chan_t (tb_ax_t),
      .r_chan_t  (tb_r_t)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .aresetn_i(aresetn_i),
      .aw_i     (tb_ax_t'(aw_i)),
      .awvalid_i(awvalid_i),
      .awready_i(awready_i),
      .w_i      (tb_w_t'(w_i)),
      .wvalid_i (wvalid_i),
      .wready_i (wready_i),
      .b_i      (tb_b_t'(b_i)),
      .bvalid_i (bvalid_i),
      .bready_i (bready_i),
      .ar_i     (tb_ax_t'(ar_i)),
      .arvalid_i(arvalid_i),
      .arready_i(arready_i),
      .r_i      (tb_r_t'(r_i)),
      .rvalid_i (rvalid_i),
      .rready_i (rready_i),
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
