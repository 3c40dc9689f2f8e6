// axi4_checker: AXI4 protocol checker bank. Watches the five channels of one AXI4 interface
// and checks the AMBA AXI4 protocol rules, each its own fault code. Pipeline T (tap) -> E
// (every rule in parallel, tracker updates) -> W (status, history, trig_o); configuration and
// readout over the common register port.

module axi4_checker
  import cmn_pkg::*;
  import axi4_pkg::*;
  import axi4_reg_pkg::*;
#(
    parameter int unsigned ID_W = AX_ID_W,
    parameter int unsigned ADDR_W = AX_ADDR_W,
    parameter int unsigned DATA_W = AX_DATA_W,
    parameter int unsigned USER_W = AX_USER_W,
    parameter int unsigned MAX_RD = AX_MAX_RD,
    parameter int unsigned MAX_WR = AX_MAX_WR,
    parameter int unsigned EARLY_W = AX_EARLY_W,
    parameter int unsigned HIST_DEPTH = AX_HIST_DEPTH,
    parameter type aw_chan_t = axi4_pkg::axi4_aw_t,
    parameter type w_chan_t = axi4_pkg::axi4_w_t,
    parameter type b_chan_t = axi4_pkg::axi4_b_t,
    parameter type ar_chan_t = axi4_pkg::axi4_ar_t,
    parameter type r_chan_t = axi4_pkg::axi4_r_t,
    parameter type slv_req_t = cmn_pkg::cmn_slv_req_t,
    parameter type slv_rsp_t = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     aresetn_i,
    input  aw_chan_t aw_i,
    input  logic     awvalid_i,
    input  logic     awready_i,
    input  w_chan_t  w_i,
    input  logic     wvalid_i,
    input  logic     wready_i,
    input  b_chan_t  b_i,
    input  logic     bvalid_i,
    input  logic     bready_i,
    input  ar_chan_t ar_i,
    input  logic     arvalid_i,
    input  logic     arready_i,
    input  r_chan_t  r_i,
    input  logic     rvalid_i,
    input  logic     rready_i,
    input  logic     trig_i,
    input  slv_req_t slv_req_i,
    output logic     slv_gnt_o,
    output slv_rsp_t slv_rsp_o,
    output logic     trig_o,
    output logic     fault_o,
    output logic     irq_o
);

  // -------------------------------------------------------------------------------------------
  // Parameter checks: one localparam per struct field width, then the checks
  // -------------------------------------------------------------------------------------------
  localparam int unsigned UserBits = (USER_W > 0) ? USER_W : 1;
  localparam int unsigned StrbW = DATA_W / 8;
  localparam int unsigned BusSize = $clog2(StrbW);
  localparam int unsigned PosW = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1;
  localparam int unsigned WrCntW = $clog2(MAX_WR + 1);
  localparam int unsigned RdCntW = $clog2(MAX_RD + 1);
  localparam int unsigned ECntW = $clog2(EARLY_W + 1);
  localparam aw_chan_t AwProbe = '0;
  localparam ar_chan_t ArProbe = '0;
  localparam w_chan_t WProbe = '0;
  localparam b_chan_t BProbe = '0;
  localparam r_chan_t RProbe = '0;
  localparam slv_req_t ReqProbe = '0;
  localparam slv_rsp_t RspProbe = '0;

  if (ID_W < 1 || ID_W > AX_MAX_ID_W) begin : gen_bad_id_w
    $fatal(1, "axi4_checker: ID_W must be 1 to 8");
  end
  if (ADDR_W < 12 || ADDR_W > AX_MAX_ADDR_W) begin : gen_bad_addr_w
    $fatal(1, "axi4_checker: ADDR_W must be 12 to 32");
  end
  if (DATA_W != 32 && DATA_W != 64 && DATA_W != 128 && DATA_W != 256 && DATA_W != 512 &&
      DATA_W != 1024) begin : gen_bad_data_w
    $fatal(1, "axi4_checker: DATA_W must be 32, 64, 128, 256, 512 or 1024");
  end
  if (USER_W > AX_MAX_USER_W) begin : gen_bad_user_w
    $fatal(1, "axi4_checker: USER_W must be 0 to 32");
  end
  if (MAX_RD < 1 || MAX_RD > AX_MAX_TRACK || MAX_WR < 1 || MAX_WR > AX_MAX_TRACK)
  begin : gen_bad_track
    $fatal(1, "axi4_checker: MAX_RD and MAX_WR must be 1 to 32");
  end
  if (EARLY_W < 1 || EARLY_W > AX_MAX_EARLY) begin : gen_bad_early_w
    $fatal(1, "axi4_checker: EARLY_W must be 1 to 16");
  end
  if (HIST_DEPTH < 2 || (HIST_DEPTH & (HIST_DEPTH - 1)) != 0 ||
      (HIST_DEPTH > 16 && HIST_DEPTH < 64) || HIST_DEPTH > 4096) begin : gen_bad_depth
    $fatal(1, "axi4_checker: HIST_DEPTH must be a power of two, 2 to 16 or 64 to 4096");
  end
  if ($bits(
          AwProbe.id
      ) != ID_W || $bits(
          ArProbe.id
      ) != ID_W || $bits(
          BProbe.id
      ) != ID_W || $bits(
          RProbe.id
      ) != ID_W) begin : gen_bad_id_fields
    $fatal(1, "axi4_checker: every channel's id must be ID_W bits");
  end
  if ($bits(AwProbe.addr) != ADDR_W || $bits(ArProbe.addr) != ADDR_W) begin : gen_bad_addr
    $fatal(1, "axi4_checker: aw_chan_t and ar_chan_t addr must be ADDR_W bits");
  end
  if ($bits(
          AwProbe.len
      ) != AX_LEN_W || $bits(
          AwProbe.size
      ) != 3 || $bits(
          AwProbe.burst
      ) != 2 || $bits(
          AwProbe.lock
      ) != 1 || $bits(
          AwProbe.cache
      ) != 4 || $bits(
          AwProbe.prot
      ) != 3 || $bits(
          AwProbe.qos
      ) != 4 || $bits(
          AwProbe.region
      ) != 4) begin : gen_bad_aw_fields
    $fatal(1, "axi4_checker: aw_chan_t fields must have the AXI4 widths");
  end
  if ($bits(
          ArProbe.len
      ) != AX_LEN_W || $bits(
          ArProbe.size
      ) != 3 || $bits(
          ArProbe.burst
      ) != 2 || $bits(
          ArProbe.lock
      ) != 1 || $bits(
          ArProbe.cache
      ) != 4 || $bits(
          ArProbe.prot
      ) != 3 || $bits(
          ArProbe.qos
      ) != 4 || $bits(
          ArProbe.region
      ) != 4) begin : gen_bad_ar_fields
    $fatal(1, "axi4_checker: ar_chan_t fields must have the AXI4 widths");
  end
  if ($bits(
          WProbe.data
      ) != DATA_W || $bits(
          WProbe.strb
      ) != StrbW || $bits(
          WProbe.last
      ) != 1 || $bits(
          RProbe.data
      ) != DATA_W || $bits(
          RProbe.last
      ) != 1) begin : gen_bad_data_fields
    $fatal(1, "axi4_checker: w_chan_t and r_chan_t data must be DATA_W bits, strb DATA_W / 8");
  end
  if ($bits(BProbe.resp) != 2 || $bits(RProbe.resp) != 2) begin : gen_bad_resp_fields
    $fatal(1, "axi4_checker: b_chan_t and r_chan_t resp must be 2 bits");
  end
  if ($bits(
          AwProbe.user
      ) != UserBits || $bits(
          ArProbe.user
      ) != UserBits || $bits(
          WProbe.user
      ) != UserBits || $bits(
          BProbe.user
      ) != UserBits || $bits(
          RProbe.user
      ) != UserBits) begin : gen_bad_user_fields
    $fatal(1, "axi4_checker: every user field must be USER_W bits (1 bit when USER_W is 0)");
  end
  if ($bits(
          ReqProbe.addr
      ) != CMN_ADDR_W || $bits(
          ReqProbe.wdata
      ) != CMN_DATA_W || $bits(
          ReqProbe.id
      ) != CMN_ID_W || $bits(
          RspProbe.rdata
      ) != CMN_DATA_W || $bits(
          RspProbe.id
      ) != CMN_ID_W) begin : gen_bad_slv
    $fatal(1, "axi4_checker: the register port must have a 16-bit addr, 32-bit data, 4-bit id");
  end

  // -------------------------------------------------------------------------------------------
  // Time base
  // -------------------------------------------------------------------------------------------
  logic [CMN_TIME_W-1:0] time_now;
  logic                  time_load;
  logic [CMN_TIME_W-1:0] time_load_value;

  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_load_value),
      .time_o      (time_now)
  );

  // -------------------------------------------------------------------------------------------
  // T: tap
  // -------------------------------------------------------------------------------------------
  logic     tap_aresetn;
  aw_chan_t tap_aw;
  logic     tap_awvalid;
  logic     tap_awready;
  w_chan_t  tap_w;
  logic     tap_wvalid;
  logic     tap_wready;
  b_chan_t  tap_b;
  logic     tap_bvalid;
  logic     tap_bready;
  ar_chan_t tap_ar;
  logic     tap_arvalid;
  logic     tap_arready;
  r_chan_t  tap_r;
  logic     tap_rvalid;
  logic     tap_rready;
  logic     tap_trig;

  axi4_tap #(
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_tap (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .aresetn_i(aresetn_i),
      .aw_i     (aw_i),
      .awvalid_i(awvalid_i),
      .awready_i(awready_i),
      .w_i      (w_i),
      .wvalid_i (wvalid_i),
      .wready_i (wready_i),
      .b_i      (b_i),
      .bvalid_i (bvalid_i),
      .bready_i (bready_i),
      .ar_i     (ar_i),
      .arvalid_i(arvalid_i),
      .arready_i(arready_i),
      .r_i      (r_i),
      .rvalid_i (rvalid_i),
      .rready_i (rready_i),
      .trig_i   (trig_i),
      .aresetn_o(tap_aresetn),
      .aw_o     (tap_aw),
      .awvalid_o(tap_awvalid),
      .awready_o(tap_awready),
      .w_o      (tap_w),
      .wvalid_o (tap_wvalid),
      .wready_o (tap_wready),
      .b_o      (tap_b),
      .bvalid_o (tap_bvalid),
      .bready_o (tap_bready),
      .ar_o     (tap_ar),
      .arvalid_o(tap_arvalid),
      .arready_o(tap_arready),
      .r_o      (tap_r),
      .rvalid_o (tap_rvalid),
      .rready_o (tap_rready),
      .trig_o   (tap_trig)
  );

  // -------------------------------------------------------------------------------------------
  // E: handshake rules. Without user signals the 1-bit user field is not part of the payload.
  // -------------------------------------------------------------------------------------------
  aw_chan_t aw_pay;
  w_chan_t  w_pay;
  b_chan_t  b_pay;
  ar_chan_t ar_pay;
  r_chan_t  r_pay;

  always_comb begin
    aw_pay = tap_aw;
    w_pay  = tap_w;
    b_pay  = tap_b;
    ar_pay = tap_ar;
    r_pay  = tap_r;
    if (USER_W == 0) begin
      aw_pay.user = '0;
      w_pay.user  = '0;
      b_pay.user  = '0;
      ar_pay.user = '0;
      r_pay.user  = '0;
    end
  end

  axi4_cfg_t                                  cfg_active;
  logic      [AX_NUM_CH-1:0][AX_HS_RULES-1:0] hs_fault;
  logic      [AX_NUM_CH-1:0]                  hs;
  logic      [AX_NUM_CH-1:0]                  first;
  logic      [AX_NUM_CH-1:0]                  ch_valid;
  logic      [AX_NUM_CH-1:0]                  ch_ready;

  assign ch_valid[AX_CH_AW] = tap_awvalid;
  assign ch_valid[AX_CH_W]  = tap_wvalid;
  assign ch_valid[AX_CH_B]  = tap_bvalid;
  assign ch_valid[AX_CH_AR] = tap_arvalid;
  assign ch_valid[AX_CH_R]  = tap_rvalid;
  assign ch_ready[AX_CH_AW] = tap_awready;
  assign ch_ready[AX_CH_W]  = tap_wready;
  assign ch_ready[AX_CH_B]  = tap_bready;
  assign ch_ready[AX_CH_AR] = tap_arready;
  assign ch_ready[AX_CH_R]  = tap_rready;

  axi4_hs_chk #(
      .PAY_W($bits(aw_chan_t))
  ) u_hs_aw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .valid_i      (ch_valid[AX_CH_AW]),
      .ready_i      (ch_ready[AX_CH_AW]),
      .payload_i    (aw_pay),
      .ready_limit_i(cfg_active.ready_limit),
      .fault_o      (hs_fault[AX_CH_AW]),
      .hs_o         (hs[AX_CH_AW]),
      .first_o      (first[AX_CH_AW])
  );

  axi4_hs_chk #(
      .PAY_W($bits(w_chan_t))
  ) u_hs_w (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .valid_i      (ch_valid[AX_CH_W]),
      .ready_i      (ch_ready[AX_CH_W]),
      .payload_i    (w_pay),
      .ready_limit_i(cfg_active.ready_limit),
      .fault_o      (hs_fault[AX_CH_W]),
      .hs_o         (hs[AX_CH_W]),
      .first_o      (first[AX_CH_W])
  );

  axi4_hs_chk #(
      .PAY_W($bits(b_chan_t))
  ) u_hs_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .valid_i      (ch_valid[AX_CH_B]),
      .ready_i      (ch_ready[AX_CH_B]),
      .payload_i    (b_pay),
      .ready_limit_i(cfg_active.ready_limit),
      .fault_o      (hs_fault[AX_CH_B]),
      .hs_o         (hs[AX_CH_B]),
      .first_o      (first[AX_CH_B])
  );

  axi4_hs_chk #(
      .PAY_W($bits(ar_chan_t))
  ) u_hs_ar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .valid_i      (ch_valid[AX_CH_AR]),
      .ready_i      (ch_ready[AX_CH_AR]),
      .payload_i    (ar_pay),
      .ready_limit_i(cfg_active.ready_limit),
      .fault_o      (hs_fault[AX_CH_AR]),
      .hs_o         (hs[AX_CH_AR]),
      .first_o      (first[AX_CH_AR])
  );

  axi4_hs_chk #(
      .PAY_W($bits(r_chan_t))
  ) u_hs_r (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .valid_i      (ch_valid[AX_CH_R]),
      .ready_i      (ch_ready[AX_CH_R]),
      .payload_i    (r_pay),
      .ready_limit_i(cfg_active.ready_limit),
      .fault_o      (hs_fault[AX_CH_R]),
      .hs_o         (hs[AX_CH_R]),
      .first_o      (first[AX_CH_R])
  );

  // -------------------------------------------------------------------------------------------
  // E: address rules
  // -------------------------------------------------------------------------------------------
  logic [AX_AD_RULES-1:0] aw_fault;
  logic [AX_AD_RULES-1:0] ar_fault;
  logic                   aw_lanes_ok;
  logic                   ar_lanes_ok;

  axi4_addr_chk #(
      .ADDR_W  (ADDR_W),
      .BUS_SIZE(BusSize)
  ) u_addr_aw (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hs_i      (hs[AX_CH_AW]),
      .addr_i    (tap_aw.addr),
      .len_i     (tap_aw.len),
      .size_i    (tap_aw.size),
      .burst_i   (tap_aw.burst),
      .lock_i    (tap_aw.lock),
      .cache_i   (tap_aw.cache),
      .fault_o   (aw_fault),
      .lanes_ok_o(aw_lanes_ok)
  );

  axi4_addr_chk #(
      .ADDR_W  (ADDR_W),
      .BUS_SIZE(BusSize)
  ) u_addr_ar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hs_i      (hs[AX_CH_AR]),
      .addr_i    (tap_ar.addr),
      .len_i     (tap_ar.len),
      .size_i    (tap_ar.size),
      .burst_i   (tap_ar.burst),
      .lock_i    (tap_ar.lock),
      .cache_i   (tap_ar.cache),
      .fault_o   (ar_fault),
      .lanes_ok_o(ar_lanes_ok)
  );

  // -------------------------------------------------------------------------------------------
  // E: trackers
  // -------------------------------------------------------------------------------------------
  axi4_strb_sum_t                    w_sum;
  logic           [AX_WT_FAULTS-1:0] wt_fault;
  logic           [AX_RT_FAULTS-1:0] rt_fault;
  axi4_ctx_t                         ctx_w;
  axi4_ctx_t                         ctx_wstrb;
  axi4_ctx_t                         ctx_w_hs;
  axi4_ctx_t                         ctx_b;
  axi4_ctx_t                         ctx_b_hs;
  axi4_ctx_t                         ctx_wr_hang;
  axi4_ctx_t                         ctx_r;
  axi4_ctx_t                         ctx_rd_hang;
  logic                              cap_wr;
  logic                              cap_early;
  logic                              cap_rd;
  logic                              wr_lost;
  logic                              rd_untracked;
  logic                              rd_stuck;
  logic           [      WrCntW-1:0] wr_tracked;
  logic           [      RdCntW-1:0] rd_tracked;
  logic           [       ECntW-1:0] early_count;
  logic                              w_early;
  logic           [    AX_LEN_W-1:0] w_beat;
  logic           [    AX_LEN_W-1:0] r_beat;

  // The trackers start unsynchronised after the block's reset: the watched reset or a SYNC
  // command says when the interface is empty.
  logic                              unsync;
  logic                              cmd_sync;
  logic                              cmd_clear;
  logic           [   CMN_EVT_W-1:0] unplaced;

  axi4_sync u_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .aresetn_i(tap_aresetn),
      .sync_i   (cmd_sync),
      .w_hs_i   (hs[AX_CH_W]),
      .b_hs_i   (hs[AX_CH_B]),
      .r_hs_i   (hs[AX_CH_R]),
      .clear_i  (cmd_clear),
      .unsync_o (unsync),
      .count_o  (unplaced)
  );

  axi4_strb_sum #(
      .STRB_W(StrbW)
  ) u_strb_sum (
      .strb_i(tap_w.strb),
      .sum_o (w_sum)
  );

  axi4_wr_track #(
      .ID_W    (ID_W),
      .ADDR_W  (ADDR_W),
      .BUS_SIZE(BusSize),
      .MAX_WR  (MAX_WR),
      .EARLY_W (EARLY_W)
  ) u_wr_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aresetn_i    (tap_aresetn),
      .unsync_i     (unsync),
      .aw_hs_i      (hs[AX_CH_AW]),
      .aw_id_i      (tap_aw.id),
      .aw_addr_i    (tap_aw.addr),
      .aw_len_i     (tap_aw.len),
      .aw_size_i    (tap_aw.size),
      .aw_burst_i   (tap_aw.burst),
      .aw_lock_i    (tap_aw.lock),
      .aw_lanes_ok_i(aw_lanes_ok),
      .w_hs_i       (hs[AX_CH_W]),
      .w_last_i     (tap_w.last),
      .w_sum_i      (w_sum),
      .b_first_i    (first[AX_CH_B]),
      .b_hs_i       (hs[AX_CH_B]),
      .b_id_i       (tap_b.id),
      .b_resp_i     (tap_b.resp),
      .wr_limit_i   (cfg_active.wr_limit),
      .fault_o      (wt_fault),
      .ctx_w_o      (ctx_w),
      .ctx_wstrb_o  (ctx_wstrb),
      .ctx_w_hs_o   (ctx_w_hs),
      .ctx_b_o      (ctx_b),
      .ctx_b_hs_o   (ctx_b_hs),
      .ctx_hang_o   (ctx_wr_hang),
      .cap_wr_o     (cap_wr),
      .cap_early_o  (cap_early),
      .lost_o       (wr_lost),
      .tracked_o    (wr_tracked),
      .early_o      (early_count),
      .w_early_o    (w_early),
      .w_beat_o     (w_beat)
  );

  axi4_rd_track #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .MAX_RD(MAX_RD)
  ) u_rd_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aresetn_i  (tap_aresetn),
      .unsync_i   (unsync),
      .ar_hs_i    (hs[AX_CH_AR]),
      .ar_id_i    (tap_ar.id),
      .ar_addr_i  (tap_ar.addr),
      .ar_len_i   (tap_ar.len),
      .ar_lock_i  (tap_ar.lock),
      .r_first_i  (first[AX_CH_R]),
      .r_hs_i     (hs[AX_CH_R]),
      .r_id_i     (tap_r.id),
      .r_resp_i   (tap_r.resp),
      .r_last_i   (tap_r.last),
      .rd_limit_i (cfg_active.rd_limit),
      .fault_o    (rt_fault),
      .ctx_r_o    (ctx_r),
      .ctx_hang_o (ctx_rd_hang),
      .cap_rd_o   (cap_rd),
      .untracked_o(rd_untracked),
      .stuck_o    (rd_stuck),
      .tracked_o  (rd_tracked),
      .r_beat_o   (r_beat)
  );

  // -------------------------------------------------------------------------------------------
  // E: the fault vector, the contexts and the capacity events
  // -------------------------------------------------------------------------------------------
  logic      [AX_NUM_FAULTS-1:0] fault_raw;
  axi4_ctx_t [   AX_NUM_CTX-1:0] ctx;
  logic      [   AX_NUM_CAP-1:0] cap;

  always_comb begin
    fault_raw = '0;
    for (int chan = 0; chan < AX_NUM_CH; chan++) begin
      fault_raw[AF_HS_BASE+AX_HS_RULES*chan+:AX_HS_RULES] = hs_fault[chan];
    end
    fault_raw[AF_AW_BASE+:AX_AD_RULES] = aw_fault;
    fault_raw[AF_AR_BASE+:AX_AD_RULES] = ar_fault;
    fault_raw[AF_WLAST]                = wt_fault[AX_WT_WLAST];
    fault_raw[AF_WSTRB]                = wt_fault[AX_WT_WSTRB];
    fault_raw[AF_B_NO_ADDR]            = wt_fault[AX_WT_B_NO_ADDR];
    fault_raw[AF_B_BEFORE_LAST]        = wt_fault[AX_WT_B_BEFORE_LAST];
    fault_raw[AF_B_EXOKAY]             = wt_fault[AX_WT_B_EXOKAY];
    fault_raw[AF_WR_HANG]              = wt_fault[AX_WT_HANG];
    fault_raw[AF_R_NO_READ]            = rt_fault[AX_RT_NO_READ];
    fault_raw[AF_RLAST]                = rt_fault[AX_RT_RLAST];
    fault_raw[AF_R_EXOKAY]             = rt_fault[AX_RT_EXOKAY];
    fault_raw[AF_RD_HANG]              = rt_fault[AX_RT_HANG];
  end

  always_comb begin
    ctx = '0;
    ctx[AX_CTX_AW].id[ID_W-1:0] = tap_aw.id;
    ctx[AX_CTX_AW].addr[ADDR_W-1:0] = tap_aw.addr;
    ctx[AX_CTX_AR].id[ID_W-1:0] = tap_ar.id;
    ctx[AX_CTX_AR].addr[ADDR_W-1:0] = tap_ar.addr;
    ctx[AX_CTX_W] = ctx_w;
    ctx[AX_CTX_WSTRB] = ctx_wstrb;
    ctx[AX_CTX_W_HS] = ctx_w_hs;
    ctx[AX_CTX_B] = ctx_b;
    ctx[AX_CTX_B_HS] = ctx_b_hs;
    ctx[AX_CTX_R] = ctx_r;
    ctx[AX_CTX_WR_HANG] = ctx_wr_hang;
    ctx[AX_CTX_RD_HANG] = ctx_rd_hang;
  end

  always_comb begin
    cap = '0;
    cap[AC_WR] = cap_wr;
    cap[AC_RD] = cap_rd;
    cap[AC_EARLY] = cap_early;
  end

  // -------------------------------------------------------------------------------------------
  // Register port, configuration
  // -------------------------------------------------------------------------------------------
  logic                                               cmd_commit;
  logic                                               cmd_cancel;
  logic                                               cmd_rearm;
  logic                                               cmd_sw_trig;
  logic        [    AX_NUM_FAULTS-1:0]                sticky_clr;
  logic        [       AX_NUM_CAP-1:0]                cap_sticky_clr;
  logic                                               stg_we;
  axi4_cfg_t                                          stg_cfg;
  axi4_cfg_t                                          cfg_staged;
  cmn_commit_e                                        commit_state;
  logic        [      AX_REASON_W-1:0]                commit_reason;
  logic                                               reject_err;
  logic                                               commit_pending;
  logic        [        CMN_EVT_W-1:0]                land_count;
  logic                                               landed;
  logic                                               rejected;
  logic                                               any_e;
  logic                                               any_w;
  logic                                               cap_any_w;
  logic        [    AX_NUM_FAULTS-1:0]                sticky;
  logic        [    AX_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count;
  logic        [       AX_NUM_CAP-1:0]                cap_sticky;
  logic        [       AX_NUM_CAP-1:0][CMN_EVT_W-1:0] cap_count;
  logic                                               fv_valid;
  axi4_viol_t                                         fv;
  logic        [       CMN_TIME_W-1:0]                fv_time;
  logic                                               fault_pin;
  cmn_hist_e                                          hist_state;
  logic        [               PosW:0]                hist_valid;
  logic        [             PosW-1:0]                hist_wptr;
  logic                                               hist_trig_placed;
  logic        [               PosW:0]                hist_trig_index;
  logic                                               hist_rd_req;
  logic        [             PosW-1:0]                hist_rd_index;
  logic        [AX_ENTRY_WORDS*32-1:0]                hist_rdata;
  logic                                               hist_frozen;

  axi4_cfg #(
      .HIST_DEPTH(HIST_DEPTH)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we),
      .stg_cfg_i   (stg_cfg),
      .commit_i    (cmd_commit),
      .cancel_i    (cmd_cancel),
      .clear_i     (cmd_clear),
      .staged_o    (cfg_staged),
      .active_o    (cfg_active),
      .state_o     (commit_state),
      .reason_o    (commit_reason),
      .reject_err_o(reject_err),
      .pending_o   (commit_pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  axi4_slave #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .USER_W    (USER_W),
      .MAX_WR    (MAX_WR),
      .MAX_RD    (MAX_RD),
      .EARLY_W   (EARLY_W),
      .HIST_DEPTH(HIST_DEPTH),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_slave (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slv_req_i         (slv_req_i),
      .slv_gnt_o         (slv_gnt_o),
      .slv_rsp_o         (slv_rsp_o),
      .time_i            (time_now),
      .time_load_o       (time_load),
      .time_load_value_o (time_load_value),
      .cmd_commit_o      (cmd_commit),
      .cmd_cancel_o      (cmd_cancel),
      .cmd_clear_o       (cmd_clear),
      .cmd_rearm_o       (cmd_rearm),
      .cmd_sw_trig_o     (cmd_sw_trig),
      .cmd_sync_o        (cmd_sync),
      .sticky_clr_o      (sticky_clr),
      .cap_sticky_clr_o  (cap_sticky_clr),
      .stg_we_o          (stg_we),
      .stg_cfg_o         (stg_cfg),
      .staged_i          (cfg_staged),
      .active_i          (cfg_active),
      .commit_state_i    (commit_state),
      .commit_reason_i   (commit_reason),
      .reject_err_i      (reject_err),
      .commit_pending_i  (commit_pending),
      .land_count_i      (land_count),
      .sticky_i          (sticky),
      .count_i           (count),
      .cap_sticky_i      (cap_sticky),
      .cap_count_i       (cap_count),
      .fv_valid_i        (fv_valid),
      .fv_i              (fv),
      .fv_time_i         (fv_time),
      .fault_pin_i       (fault_pin),
      .wr_lost_i         (wr_lost),
      .rd_untracked_i    (rd_untracked),
      .rd_stuck_i        (rd_stuck),
      .aresetn_i         (tap_aresetn),
      .unsync_i          (unsync),
      .unplaced_i        (unplaced),
      .wr_tracked_i      (wr_tracked),
      .rd_tracked_i      (rd_tracked),
      .early_i           (early_count),
      .hist_state_i      (hist_state),
      .hist_valid_i      (hist_valid),
      .hist_wptr_i       (hist_wptr),
      .hist_trig_placed_i(hist_trig_placed),
      .hist_trig_index_i (hist_trig_index),
      .hist_rd_req_o     (hist_rd_req),
      .hist_rd_index_o   (hist_rd_index),
      .hist_rdata_i      (hist_rdata),
      .evt_fault_i       (any_w),
      .evt_frozen_i      (hist_frozen),
      .evt_landed_i      (landed),
      .evt_rejected_i    (rejected),
      .evt_capacity_i    (cap_any_w),
      .irq_o             (irq_o)
  );

  // -------------------------------------------------------------------------------------------
  // W: status and history
  // -------------------------------------------------------------------------------------------
  axi4_status u_status (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fault_i         (fault_raw),
      .ctx_i           (ctx),
      .cap_i           (cap),
      .fault_en_i      (cfg_active.fault_en),
      .time_i          (time_now),
      .clear_i         (cmd_clear),
      .sticky_clr_i    (sticky_clr),
      .cap_sticky_clr_i(cap_sticky_clr),
      .sw_trig_i       (cmd_sw_trig),
      .any_e_o         (any_e),
      .any_w_o         (any_w),
      .cap_any_w_o     (cap_any_w),
      .sticky_o        (sticky),
      .count_o         (count),
      .cap_sticky_o    (cap_sticky),
      .cap_count_o     (cap_count),
      .fv_valid_o      (fv_valid),
      .fv_o            (fv),
      .fv_time_o       (fv_time),
      .trig_o          (trig_o),
      .fault_o         (fault_pin)
  );

  assign fault_o = fault_pin;

  axi4_hist #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .HIST_DEPTH(HIST_DEPTH)
  ) u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aresetn_i     (tap_aresetn),
      .aw_hs_i       (hs[AX_CH_AW]),
      .aw_id_i       (tap_aw.id),
      .aw_addr_i     (tap_aw.addr),
      .aw_len_i      (tap_aw.len),
      .aw_size_i     (tap_aw.size),
      .aw_burst_i    (tap_aw.burst),
      .aw_lock_i     (tap_aw.lock),
      .aw_cache_i    (tap_aw.cache),
      .w_hs_i        (hs[AX_CH_W]),
      .w_last_i      (tap_w.last),
      .w_early_i     (w_early),
      .w_sum_i       (w_sum),
      .w_beat_i      (w_beat),
      .b_hs_i        (hs[AX_CH_B]),
      .b_id_i        (tap_b.id),
      .b_resp_i      (tap_b.resp),
      .ar_hs_i       (hs[AX_CH_AR]),
      .ar_id_i       (tap_ar.id),
      .ar_addr_i     (tap_ar.addr),
      .ar_len_i      (tap_ar.len),
      .ar_size_i     (tap_ar.size),
      .ar_burst_i    (tap_ar.burst),
      .ar_lock_i     (tap_ar.lock),
      .ar_cache_i    (tap_ar.cache),
      .r_hs_i        (hs[AX_CH_R]),
      .r_id_i        (tap_r.id),
      .r_resp_i      (tap_r.resp),
      .r_last_i      (tap_r.last),
      .r_beat_i      (r_beat),
      .tap_trig_i    (tap_trig),
      .fault_e_i     (any_e),
      .time_i        (time_now),
      .trig_in_en_i  (cfg_active.trig_in_en),
      .sw_trig_i     (cmd_sw_trig),
      .freeze_count_i(cfg_active.freeze_count),
      .rearm_i       (cmd_rearm),
      .rd_req_i      (hist_rd_req),
      .rd_index_i    (hist_rd_index),
      .rd_data_o     (hist_rdata),
      .state_o       (hist_state),
      .valid_o       (hist_valid),
      .wptr_o        (hist_wptr),
      .trig_placed_o (hist_trig_placed),
      .trig_index_o  (hist_trig_index),
      .frozen_o      (hist_frozen)
  );

  // The AR lanes are not used: read data carries no strobe.
  logic unused_ar_lanes;
  assign unused_ar_lanes = ar_lanes_ok;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // trig_o rises in W, the cycle after an E cycle with an enabled fault: within 2 cycles of
  // the violating handshake's cycle.
  a_trig_after_fault :
  assert property (any_e |=> trig_o);
  // Every output is known out of reset.
  a_outputs_known :
  assert property (!$isunknown({trig_o, fault_o, irq_o, slv_gnt_o}));
  // Legal handshakes only outside the watched reset; every fault bit is one of the codes.
  a_hs_outside_reset :
  assert property (hs != '0 |-> tap_aresetn);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
