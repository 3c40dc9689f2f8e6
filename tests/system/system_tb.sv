// system_tb: survey_probe, ddr3_timing_checker and axi4_checker, each on its own clock and reset,
// linked through xtrig_matrix on a fourth clock; every instrument pin flattened for the bench.

module system_tb #(
    parameter int unsigned SP_TRACE_DEPTH = 64,
    parameter int unsigned DD_PHASES = 2,
    parameter int unsigned DD_RANKS = 1,
    parameter int unsigned DD_ROW_W = 16,
    parameter int unsigned DD_HIST_DEPTH = 16,
    parameter int unsigned AX_ID_W = 4,
    parameter int unsigned AX_ADDR_W = 32,
    parameter int unsigned AX_DATA_W = 32,
    parameter int unsigned AX_MAX_RD = 4,
    parameter int unsigned AX_MAX_WR = 4,
    parameter int unsigned AX_EARLY_W = 4,
    parameter int unsigned AX_HIST_DEPTH = 16,
    localparam int unsigned SpReqW = $bits(survey_probe_pkg::mon_req_t),
    localparam int unsigned SpRspW = $bits(survey_probe_pkg::mon_rsp_t),
    localparam int unsigned SpSlvReqW = $bits(survey_probe_pkg::slv_req_t),
    localparam int unsigned SpSlvRspW = $bits(survey_probe_pkg::slv_rsp_t),
    localparam int unsigned CmnSlvReqW = $bits(cmn_pkg::cmn_slv_req_t),
    localparam int unsigned CmnSlvRspW = $bits(cmn_pkg::cmn_slv_rsp_t),
    localparam int unsigned DdSlotW = 2 * DD_RANKS + 6 + DD_ROW_W,
    localparam int unsigned AxBits = AX_ID_W + AX_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4 + 1,
    localparam int unsigned AxWBits = AX_DATA_W + AX_DATA_W / 8 + 1 + 1,
    localparam int unsigned AxBBits = AX_ID_W + 2 + 1,
    localparam int unsigned AxRBits = AX_ID_W + AX_DATA_W + 2 + 1 + 1
) (
    // survey_probe, on sp_clk_i
    input  logic                         sp_clk_i,
    input  logic                         sp_rst_ni,
    input  logic [           SpReqW-1:0] sp_mon_req_i,
    input  logic                         sp_mon_gnt_i,
    input  logic [           SpRspW-1:0] sp_mon_rsp_i,
    input  logic [        SpSlvReqW-1:0] sp_slv_req_i,
    output logic                         sp_slv_gnt_o,
    output logic [        SpSlvRspW-1:0] sp_slv_rsp_o,
    output logic                         sp_trig_o,
    output logic                         sp_fault_o,
    output logic                         sp_irq_o,
    output logic                         sp_trig_i_o,
    // ddr3_timing_checker, on dd_clk_i
    input  logic                         dd_clk_i,
    input  logic                         dd_rst_ni,
    input  logic [DD_PHASES*DdSlotW-1:0] dd_dfi_slot_i,
    input  logic                         dd_dfi_reset_n_i,
    input  logic [       CmnSlvReqW-1:0] dd_slv_req_i,
    output logic                         dd_slv_gnt_o,
    output logic [       CmnSlvRspW-1:0] dd_slv_rsp_o,
    output logic                         dd_trig_o,
    output logic                         dd_fault_o,
    output logic                         dd_irq_o,
    output logic                         dd_trig_i_o,
    // axi4_checker, on ax_clk_i
    input  logic                         ax_clk_i,
    input  logic                         ax_rst_ni,
    input  logic                         ax_aresetn_i,
    input  logic [           AxBits-1:0] ax_aw_i,
    input  logic                         ax_awvalid_i,
    input  logic                         ax_awready_i,
    input  logic [          AxWBits-1:0] ax_w_i,
    input  logic                         ax_wvalid_i,
    input  logic                         ax_wready_i,
    input  logic [          AxBBits-1:0] ax_b_i,
    input  logic                         ax_bvalid_i,
    input  logic                         ax_bready_i,
    input  logic [           AxBits-1:0] ax_ar_i,
    input  logic                         ax_arvalid_i,
    input  logic                         ax_arready_i,
    input  logic [          AxRBits-1:0] ax_r_i,
    input  logic                         ax_rvalid_i,
    input  logic                         ax_rready_i,
    input  logic [       CmnSlvReqW-1:0] ax_slv_req_i,
    output logic                         ax_slv_gnt_o,
    output logic [       CmnSlvRspW-1:0] ax_slv_rsp_o,
    output logic                         ax_trig_o,
    output logic                         ax_fault_o,
    output logic                         ax_irq_o,
    output logic                         ax_trig_i_o,
    // xtrig_matrix core and register port, on xt_clk_i
    input  logic                         xt_clk_i,
    input  logic                         xt_rst_ni,
    input  logic [       CmnSlvReqW-1:0] xt_slv_req_i,
    output logic                         xt_slv_gnt_o,
    output logic [       CmnSlvRspW-1:0] xt_slv_rsp_o,
    output logic                         xt_ext_o,
    output logic                         xt_fault_o,
    output logic                         xt_irq_o
);

  // -------------------------------------------------------------------------------------------
  // Cross-trigger links: port 0 survey_probe, port 1 DDR3, port 2 AXI4
  // -------------------------------------------------------------------------------------------
  logic sp_trig_in;
  logic dd_trig_in;
  logic ax_trig_in;

  assign sp_trig_i_o = sp_trig_in;
  assign dd_trig_i_o = dd_trig_in;
  assign ax_trig_i_o = ax_trig_in;

  localparam int unsigned XtPorts = 3;

  logic                  [XtPorts-1:0] xt_port_clk;
  logic                  [XtPorts-1:0] xt_port_rst_n;
  logic                  [XtPorts-1:0] xt_port_trig_in;
  logic                  [XtPorts-1:0] xt_port_fault_in;
  logic                  [XtPorts-1:0] xt_port_trig_out;
  cmn_pkg::cmn_slv_rsp_t               xt_slv_rsp;

  assign xt_port_clk      = {ax_clk_i, dd_clk_i, sp_clk_i};
  assign xt_port_rst_n    = {ax_rst_ni, dd_rst_ni, sp_rst_ni};
  assign xt_port_trig_in  = {ax_trig_o, dd_trig_o, sp_trig_o};
  assign xt_port_fault_in = {ax_fault_o, dd_fault_o, sp_fault_o};
  assign sp_trig_in       = xt_port_trig_out[0];
  assign dd_trig_in       = xt_port_trig_out[1];
  assign ax_trig_in       = xt_port_trig_out[2];

  // Every instrument port on its own clock; the external input held low.
  xtrig_matrix #(
      .PORTS     (XtPorts),
      .CHANNELS  (4),
      .EXT_IN    (1),
      .EXT_OUT   (1),
      .PORT_ASYNC(16'h0007),
      .LOG_DEPTH (32)
  ) u_xtrig (
      .clk_i       (xt_clk_i),
      .rst_ni      (xt_rst_ni),
      .port_clk_i  (xt_port_clk),
      .port_rst_ni (xt_port_rst_n),
      .port_trig_i (xt_port_trig_in),
      .port_fault_i(xt_port_fault_in),
      .port_trig_o (xt_port_trig_out),
      .ext_i       (1'b0),
      .ext_o       (xt_ext_o),
      .slv_req_i   (cmn_pkg::cmn_slv_req_t'(xt_slv_req_i)),
      .slv_gnt_o   (xt_slv_gnt_o),
      .slv_rsp_o   (xt_slv_rsp),
      .fault_o     (xt_fault_o),
      .irq_o       (xt_irq_o)
  );

  assign xt_slv_rsp_o = xt_slv_rsp;

  // -------------------------------------------------------------------------------------------
  // survey_probe
  // -------------------------------------------------------------------------------------------
  survey_probe_pkg::slv_rsp_t sp_slv_rsp;

  survey_probe #(
      .TRACE_DEPTH(SP_TRACE_DEPTH)
  ) u_sp (
      .clk_i    (sp_clk_i),
      .rst_ni   (sp_rst_ni),
      .mon_req_i(survey_probe_pkg::mon_req_t'(sp_mon_req_i)),
      .mon_gnt_i(sp_mon_gnt_i),
      .mon_rsp_i(survey_probe_pkg::mon_rsp_t'(sp_mon_rsp_i)),
      .slv_req_i(survey_probe_pkg::slv_req_t'(sp_slv_req_i)),
      .slv_gnt_o(sp_slv_gnt_o),
      .slv_rsp_o(sp_slv_rsp),
      .trig_i   (sp_trig_in),
      .trig_o   (sp_trig_o),
      .fault_o  (sp_fault_o),
      .irq_o    (sp_irq_o)
  );

  assign sp_slv_rsp_o = sp_slv_rsp;

  // -------------------------------------------------------------------------------------------
  // ddr3_timing_checker
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [DD_RANKS-1:0] cke;
    logic [DD_RANKS-1:0] cs_n;
    logic                ras_n;
    logic                cas_n;
    logic                we_n;
    logic [2:0]          bank;
    logic [DD_ROW_W-1:0] address;
  } dd_slot_t;

  cmn_pkg::cmn_slv_rsp_t dd_slv_rsp;

  ddr3_timing_checker #(
      .PHASES    (DD_PHASES),
      .RANKS     (DD_RANKS),
      .ROW_W     (DD_ROW_W),
      .HIST_DEPTH(DD_HIST_DEPTH),
      .slot_t    (dd_slot_t)
  ) u_ddr3 (
      .clk_i        (dd_clk_i),
      .rst_ni       (dd_rst_ni),
      .dfi_slot_i   (dd_dfi_slot_i),
      .dfi_reset_n_i(dd_dfi_reset_n_i),
      .trig_i       (dd_trig_in),
      .slv_req_i    (cmn_pkg::cmn_slv_req_t'(dd_slv_req_i)),
      .slv_gnt_o    (dd_slv_gnt_o),
      .slv_rsp_o    (dd_slv_rsp),
      .trig_o       (dd_trig_o),
      .fault_o      (dd_fault_o),
      .irq_o        (dd_irq_o)
  );

  assign dd_slv_rsp_o = dd_slv_rsp;

  // -------------------------------------------------------------------------------------------
  // axi4_checker (no user signals: one unused bit in each struct)
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AX_ID_W-1:0]   id;
    logic [AX_ADDR_W-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [3:0]           region;
    logic [0:0]           user;
  } ax_ax_t;

  typedef struct packed {
    logic [AX_DATA_W-1:0]   data;
    logic [AX_DATA_W/8-1:0] strb;
    logic                   last;
    logic [0:0]             user;
  } ax_w_t;

  typedef struct packed {
    logic [AX_ID_W-1:0] id;
    logic [1:0]         resp;
    logic [0:0]         user;
  } ax_b_t;

  typedef struct packed {
    logic [AX_ID_W-1:0]   id;
    logic [AX_DATA_W-1:0] data;
    logic [1:0]           resp;
    logic                 last;
    logic [0:0]           user;
  } ax_r_t;

  cmn_pkg::cmn_slv_rsp_t ax_slv_rsp;

  axi4_checker #(
      .ID_W      (AX_ID_W),
      .ADDR_W    (AX_ADDR_W),
      .DATA_W    (AX_DATA_W),
      .USER_W    (0),
      .MAX_RD    (AX_MAX_RD),
      .MAX_WR    (AX_MAX_WR),
      .EARLY_W   (AX_EARLY_W),
      .HIST_DEPTH(AX_HIST_DEPTH),
      .aw_chan_t (ax_ax_t),
      .w_chan_t  (ax_w_t),
      .b_chan_t  (ax_b_t),
      .ar_chan_t (ax_ax_t),
      .r_chan_t  (ax_r_t)
  ) u_axi4 (
      .clk_i    (ax_clk_i),
      .rst_ni   (ax_rst_ni),
      .aresetn_i(ax_aresetn_i),
      .aw_i     (ax_ax_t'(ax_aw_i)),
      .awvalid_i(ax_awvalid_i),
      .awready_i(ax_awready_i),
      .w_i      (ax_w_t'(ax_w_i)),
      .wvalid_i (ax_wvalid_i),
      .wready_i (ax_wready_i),
      .b_i      (ax_b_t'(ax_b_i)),
      .bvalid_i (ax_bvalid_i),
      .bready_i (ax_bready_i),
      .ar_i     (ax_ax_t'(ax_ar_i)),
      .arvalid_i(ax_arvalid_i),
      .arready_i(ax_arready_i),
      .r_i      (ax_r_t'(ax_r_i)),
      .rvalid_i (ax_rvalid_i),
      .rready_i (ax_rready_i),
      .trig_i   (ax_trig_in),
      .slv_req_i(cmn_pkg::cmn_slv_req_t'(ax_slv_req_i)),
      .slv_gnt_o(ax_slv_gnt_o),
      .slv_rsp_o(ax_slv_rsp),
      .trig_o   (ax_trig_o),
      .fault_o  (ax_fault_o),
      .irq_o    (ax_irq_o)
  );

  assign ax_slv_rsp_o = ax_slv_rsp;

endmodule
