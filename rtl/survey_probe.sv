// survey_probe: on-chip assertion and trace instrument for one request/grant memory port.
// Top level: the tap, checker bank, trigger sequencer, configuration shadow, trace buffer, slave
// and the common time base, wired together; every output comes from a unit's flop.

module survey_probe
  import survey_probe_pkg::*;
#(
    parameter int unsigned ADDR_W = SP_ADDR_W,
    parameter int unsigned DATA_W = SP_DATA_W,
    parameter int unsigned ID_W = SP_ID_W,
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK = SP_WR_TRACK,
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT,
    parameter int unsigned CNT_W = SP_CNT_W,
    parameter bit AUTO_ARM = SP_AUTO_ARM,
    parameter type mon_req_t = survey_probe_pkg::mon_req_t,
    parameter type mon_rsp_t = survey_probe_pkg::mon_rsp_t,
    parameter type slv_req_t = survey_probe_pkg::slv_req_t,
    parameter type slv_rsp_t = survey_probe_pkg::slv_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mon_req_t mon_req_i,
    input  logic     mon_gnt_i,
    input  mon_rsp_t mon_rsp_i,
    input  slv_req_t slv_req_i,
    output logic     slv_gnt_o,
    output slv_rsp_t slv_rsp_o,
    input  logic     trig_i,
    output logic     trig_o,
    output logic     fault_o,
    output logic     irq_o
);

  // -----------------------------------------------------------------------------------------
  // Legality of the parameter set
  // -----------------------------------------------------------------------------------------
  localparam int unsigned TraceBase = sp_trace_base(TRACE_DEPTH);

  if ((TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0 || TRACE_DEPTH < 16 || TRACE_DEPTH > 32768)
  begin : gen_bad_depth
    $fatal(1, "survey_probe: TRACE_DEPTH must be a power of two from 16 to 32768");
  end
  if (OUTSTANDING < 1 || 64'(OUTSTANDING) > (64'd1 << ID_W)) begin : gen_bad_outstanding
    $fatal(1, "survey_probe: OUTSTANDING must be 1 to 2**ID_W");
  end
  if (WR_TRACK < 1 || WR_TRACK > 256) begin : gen_bad_wr_track
    $fatal(1, "survey_probe: WR_TRACK must be 1 to 256 (the history age is an 8-bit field)");
  end
  if (MAX_GNT_LAT < 1 || MAX_GNT_LAT > 65535) begin : gen_bad_gnt_lat
    $fatal(1, "survey_probe: MAX_GNT_LAT must be 1 to 65535");
  end
  // These size cfg_t and rec_t in the package; another value means editing the package.
  if (ADDR_W != SP_ADDR_W || DATA_W != SP_DATA_W || ID_W != SP_ID_W ||
      TRIG_STAGES != SP_TRIG_STAGES || CNT_W != SP_CNT_W) begin : gen_bad_pkg_widths
    $fatal(1, "survey_probe: ADDR_W, DATA_W, ID_W, TRIG_STAGES and CNT_W must equal the package");
  end
  if (TRIG_STAGES < 1 || TRIG_STAGES > 15 || ID_W > 8 || DATA_W < 32 || ADDR_W > 32)
  begin : gen_bad_ranges
    $fatal(1, "survey_probe: need 1 <= TRIG_STAGES <= 15, ID_W <= 8, DATA_W >= 32, ADDR_W <= 32");
  end
  if ((64'(TraceBase) * 64'd2) > (64'd1 << ADDR_W)) begin : gen_bad_window
    $fatal(1, "survey_probe: the trace window does not fit the slave address space");
  end
  // Each port struct carries its fields at the parameters' widths.
  localparam int unsigned MonReqAddrW = $bits(mon_req_i.addr);
  localparam int unsigned MonReqDataW = $bits(mon_req_i.wdata);
  localparam int unsigned MonReqIdW = $bits(mon_req_i.id);
  localparam int unsigned MonRspDataW = $bits(mon_rsp_i.rdata);
  localparam int unsigned MonRspIdW = $bits(mon_rsp_i.id);
  localparam int unsigned SlvReqAddrW = $bits(slv_req_i.addr);
  localparam int unsigned SlvReqDataW = $bits(slv_req_i.wdata);
  localparam int unsigned SlvReqIdW = $bits(slv_req_i.id);
  localparam int unsigned SlvRspDataW = $bits(slv_rsp_o.rdata);
  localparam int unsigned SlvRspIdW = $bits(slv_rsp_o.id);

  if (MonReqAddrW != ADDR_W || MonReqDataW != DATA_W || MonReqIdW != ID_W) begin : gen_bad_mon_req_t
    $fatal(1, "survey_probe: mon_req_t field widths do not match the parameters");
  end
  if (MonRspDataW != DATA_W || MonRspIdW != ID_W) begin : gen_bad_mon_rsp_t
    $fatal(1, "survey_probe: mon_rsp_t field widths do not match the parameters");
  end
  if (SlvReqAddrW != ADDR_W || SlvReqDataW != DATA_W || SlvReqIdW != ID_W) begin : gen_bad_slv_req_t
    $fatal(1, "survey_probe: slv_req_t field widths do not match the parameters");
  end
  // Handshake fields are single bits.
  localparam int unsigned MonReqReqW = $bits(mon_req_i.req);
  localparam int unsigned MonReqWeW = $bits(mon_req_i.we);
  localparam int unsigned MonRspValidW = $bits(mon_rsp_i.rvalid);
  localparam int unsigned SlvReqReqW = $bits(slv_req_i.req);
  localparam int unsigned SlvReqWeW = $bits(slv_req_i.we);
  localparam int unsigned SlvRspValidW = $bits(slv_rsp_o.rvalid);
  localparam int unsigned SlvRspErrW = $bits(slv_rsp_o.err);
  localparam int unsigned CtrlBits = MonReqReqW + MonReqWeW + MonRspValidW + SlvReqReqW
                                     + SlvReqWeW + SlvRspValidW + SlvRspErrW;
  if (CtrlBits != 7) begin : gen_bad_ctrl_bits
    $fatal(1, "survey_probe: req, we, rvalid and err of the port structs must be one bit each");
  end
  if (SlvRspDataW != DATA_W || SlvRspIdW != ID_W) begin : gen_bad_slv_rsp_t
    $fatal(1, "survey_probe: slv_rsp_t field widths do not match the parameters");
  end

  // -----------------------------------------------------------------------------------------
  // Nets between the units
  // -----------------------------------------------------------------------------------------
  tap_t                               tap;
  logic           [SP_NUM_FAULTS-1:0] fault_vec;
  bank_status_t                       bank_status;
  seq_status_t                        seq_status;
  buf_status_t                        buf_status;
  commit_status_t                     commit_status;
  cfg_t                               cfg_staged;
  cfg_t                               cfg_active;
  cfg_t                               cfg_next;
  cfg_t                               stg_cfg;
  logic                               stg_we;
  logic                               cmd_arm;
  logic                               cmd_disarm;
  logic                               cmd_commit;
  logic                               cmd_cancel;
  logic                               cmd_sw_trig;
  logic                               cmd_clear;
  logic           [SP_NUM_FAULTS-1:0] sticky_clr;
  logic                               seq_fire;
  logic                               seq_idle_next;
  logic                               buf_eval;
  logic                               buf_done;
  logic                               commit_landed;
  logic                               commit_rejected;
  logic                               rd_req;
  logic           [     SP_POS_W-1:0] rd_index;
  rec_t                               rd_data;
  logic                               evt_fault;
  logic           [    SP_TIME_W-1:0] time_now;
  logic                               time_load;
  logic           [    SP_TIME_W-1:0] time_value;

  // The FAULT interrupt cause: a cycle with any enabled fault (the vector is already gated by
  // the enables).
  assign evt_fault = |fault_vec;

  // -----------------------------------------------------------------------------------------
  // Units
  // -----------------------------------------------------------------------------------------
  // The time of every cycle: record timestamps, trigger and first-fault times, the error log
  // and REG_TIMESTAMP all read this one counter.
  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_value),
      .time_o      (time_now)
  );

  sp_tap #(
      .mon_req_t(mon_req_t),
      .mon_rsp_t(mon_rsp_t)
  ) u_tap (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mon_req_i(mon_req_i),
      .mon_gnt_i(mon_gnt_i),
      .mon_rsp_i(mon_rsp_i),
      .trig_i   (trig_i),
      .cfg_i    (cfg_active),
      .tap_o    (tap)
  );

  sp_checker_bank #(
      .OUTSTANDING(OUTSTANDING),
      .WR_TRACK   (WR_TRACK),
      .MAX_GNT_LAT(MAX_GNT_LAT)
  ) u_checker_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tap_i       (tap),
      .cfg_i       (cfg_active),
      .ts_i        (time_now),
      .clear_i     (cmd_clear),
      .sticky_clr_i(sticky_clr),
      .fault_o     (fault_vec),
      .status_o    (bank_status),
      .fault_pin_o (fault_o)
  );

  sp_trig_seq #(
      .TRIG_STAGES(TRIG_STAGES),
      .CNT_W      (CNT_W)
  ) u_trig_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_active),
      .tap_i      (tap),
      .fault_i    (fault_vec),
      .eval_i     (buf_eval),
      .sw_trig_i  (cmd_sw_trig),
      .arm_i      (cmd_arm),
      .clear_i    (cmd_clear),
      .ts_i       (time_now),
      .fire_o     (seq_fire),
      .trig_o     (trig_o),
      .idle_next_o(seq_idle_next),
      .status_o   (seq_status)
  );

  sp_cfg_shadow #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .TRIG_STAGES(TRIG_STAGES),
      .MAX_GNT_LAT(MAX_GNT_LAT)
  ) u_cfg_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stg_we_i   (stg_we),
      .stg_cfg_i  (stg_cfg),
      .commit_i   (cmd_commit),
      .cancel_i   (cmd_cancel),
      .clear_i    (cmd_clear),
      .idle_next_i(seq_idle_next),
      .staged_o   (cfg_staged),
      .active_o   (cfg_active),
      .next_o     (cfg_next),
      .status_o   (commit_status),
      .landed_o   (commit_landed),
      .rejected_o (commit_rejected)
  );

  sp_trace_buf #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .AUTO_ARM   (AUTO_ARM)
  ) u_trace_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tap_i     (tap),
      .fault_i   (fault_vec),
      .fire_i    (seq_fire),
      .stage_i   (seq_status.stage),
      .ts_i      (time_now),
      .cfg_i     (cfg_active),
      .arm_i     (cmd_arm),
      .disarm_i  (cmd_disarm),
      .eval_o    (buf_eval),
      .status_o  (buf_status),
      .done_o    (buf_done),
      .rd_req_i  (rd_req),
      .rd_index_i(rd_index),
      .rd_data_o (rd_data)
  );

  sp_slave #(
      .ADDR_W     (ADDR_W),
      .DATA_W     (DATA_W),
      .ID_W       (ID_W),
      .OUTSTANDING(OUTSTANDING),
      .WR_TRACK   (WR_TRACK),
      .TRACE_DEPTH(TRACE_DEPTH),
      .TRIG_STAGES(TRIG_STAGES),
      .MAX_GNT_LAT(MAX_GNT_LAT),
      .CNT_W      (CNT_W),
      .AUTO_ARM   (AUTO_ARM),
      .slv_req_t  (slv_req_t),
      .slv_rsp_t  (slv_rsp_t)
  ) u_slave (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slv_req_i     (slv_req_i),
      .slv_gnt_o     (slv_gnt_o),
      .slv_rsp_o     (slv_rsp_o),
      .cmd_arm_o     (cmd_arm),
      .cmd_disarm_o  (cmd_disarm),
      .cmd_commit_o  (cmd_commit),
      .cmd_cancel_o  (cmd_cancel),
      .cmd_sw_trig_o (cmd_sw_trig),
      .cmd_clear_o   (cmd_clear),
      .sticky_clr_o  (sticky_clr),
      .stg_we_o      (stg_we),
      .stg_cfg_o     (stg_cfg),
      .staged_i      (cfg_staged),
      .active_i      (cfg_active),
      .commit_i      (commit_status),
      .bank_i        (bank_status),
      .seq_i         (seq_status),
      .buf_i         (buf_status),
      .rd_req_o      (rd_req),
      .rd_index_o    (rd_index),
      .rd_data_i     (rd_data),
      .evt_fault_i   (evt_fault),
      .evt_fire_i    (seq_fire),
      .evt_done_i    (buf_done),
      .evt_landed_i  (commit_landed),
      .evt_rejected_i(commit_rejected),
      .time_i        (time_now),
      .time_load_o   (time_load),
      .time_value_o  (time_value),
      .irq_o         (irq_o)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples rst_ni at the clock; that is no synchronous reset logic.
  // ARM restarts the buffer and the sequencer's trigger count together (no fire in its cycle).
  a_arm_restarts_units :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_arm |=>
      (buf_status.state == CAP_PRE) && (buf_status.valid_count == '0) && !buf_status.triggered
      && (seq_status.trig_count == '0));
  // The sequencer fires only while the buffer evaluates, and its first fire in PRE places the
  // trigger in the ring.
  a_fire_while_eval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_fire |-> buf_eval);
  a_first_fire_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_fire && (buf_status.state == CAP_PRE)) |=> buf_status.triggered);
  a_trig_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trig_o |-> (seq_status.trig_count != '0));
  // A trace read reaches the buffer only while capture is stopped and inside the valid window.
  a_read_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req |-> !buf_eval && (rd_index < buf_status.valid_count));
  // Safe reconfiguration, checked where both copies are visible: the next-cycle copy is the
  // active copy of the next cycle, and it differs from the current one only in a cycle whose
  // sequencer idle_next is high, so the sequencer meets new settings only from the idle state.
  a_cfg_next_is_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> cfg_active == $past(cfg_next));
  a_cfg_next_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_idle_next |-> cfg_next == cfg_active);
  // One time for the whole block: it counts by one unless software loads it, and a fire and a
  // first fault take the time of their own E cycle.
  a_time_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !time_load |=> time_now == $past(
      time_now
  ) + 64'd1);
  a_fire_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_fire |=> seq_status.trig_ts == $past(
      time_now
  ));
  a_first_fault_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_fault && !bank_status.first.valid |=> bank_status.first.ts == $past(
      time_now
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
