// axi4_elab_wrap: the AXI4 checker bank with channel structs built for one ID_W, ADDR_W,
// DATA_W and USER_W set, for the elaboration check of several parameter sets (the top's
// channel types must match its parameters).

module axi4_elab_wrap
  import axi4_pkg::*;
#(
    parameter  int unsigned ID_W       = AX_ID_W,
    parameter  int unsigned ADDR_W     = AX_ADDR_W,
    parameter  int unsigned DATA_W     = AX_DATA_W,
    parameter  int unsigned USER_W     = AX_USER_W,
    parameter  int unsigned MAX_RD     = AX_MAX_RD,
    parameter  int unsigned MAX_WR     = AX_MAX_WR,
    parameter  int unsigned EARLY_W    = AX_EARLY_W,
    parameter  int unsigned HIST_DEPTH = AX_HIST_DEPTH,
    localparam int unsigned UserBits   = (USER_W > 0) ? USER_W : 1,
    localparam int unsigned AxW        = ID_W + ADDR_W + AX_LEN_W + 21 + UserBits,
    localparam int unsigned WW         = DATA_W + DATA_W / 8 + 1 + UserBits,
    localparam int unsigned BW         = ID_W + 2 + UserBits,
    localparam int unsigned RW         = ID_W + DATA_W + 3 + UserBits
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            aresetn_i,
    input  logic                  [AxW-1:0] aw_i,
    input  logic                            awvalid_i,
    input  logic                            awready_i,
    input  logic                  [ WW-1:0] w_i,
    input  logic                            wvalid_i,
    input  logic                            wready_i,
    input  logic                  [ BW-1:0] b_i,
    input  logic                            bvalid_i,
    input  logic                            bready_i,
    input  logic                  [AxW-1:0] ar_i,
    input  logic                            arvalid_i,
    input  logic                            arready_i,
    input  logic                  [ RW-1:0] r_i,
    input  logic                            rvalid_i,
    input  logic                            rready_i,
    input  logic                            trig_i,
    input  cmn_pkg::cmn_slv_req_t           slv_req_i,
    output logic                            slv_gnt_o,
    output cmn_pkg::cmn_slv_rsp_t           slv_rsp_o,
    output logic                            trig_o,
    output logic                            fault_o,
    output logic                            irq_o
);

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [ADDR_W-1:0]   addr;
    logic [AX_LEN_W-1:0] len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
    logic [3:0]          region;
    logic [UserBits-1:0] user;
  } ax_t;

  typedef struct packed {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
    logic [UserBits-1:0] user;
  } w_t;

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [1:0]          resp;
    logic [UserBits-1:0] user;
  } b_t;

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
    logic [UserBits-1:0] user;
  } r_t;

  axi4_checker #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .USER_W    (USER_W),
      .MAX_RD    (MAX_RD),
      .MAX_WR    (MAX_WR),
      .EARLY_W   (EARLY_W),
      .HIST_DEPTH(HIST_DEPTH),
      .aw_chan_t (ax_t),
      .w_chan_t  (w_t),
      .b_chan_t  (b_t),
      .ar_chan_t (ax_t),
      .r_chan_t  (r_t)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .aresetn_i(aresetn_i),
      .aw_i     (ax_t'(aw_i)),
      .awvalid_i(awvalid_i),
      .awready_i(awready_i),
      .w_i      (w_t'(w_i)),
      .wvalid_i (wvalid_i),
      .wready_i (wready_i),
      .b_i      (b_t'(b_i)),
      .bvalid_i (bvalid_i),
      .bready_i (bready_i),
      .ar_i     (ax_t'(ar_i)),
      .arvalid_i(arvalid_i),
      .arready_i(arready_i),
      .r_i      (r_t'(r_i)),
      .rvalid_i (rvalid_i),
      .rready_i (rready_i),
      .trig_i   (trig_i),
      .slv_req_i(slv_req_i),
      .slv_gnt_o(slv_gnt_o),
      .slv_rsp_o(slv_rsp_o),
      .trig_o   (trig_o),
      .fault_o  (fault_o),
      .irq_o    (irq_o)
  );

endmodule
