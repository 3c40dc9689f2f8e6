// xtrig_matrix: cross-trigger matrix linking several instruments, each on its own clock or on
// clk_i: port front ends and crossings, the one-cycle map stage, per-output one-shot, delay
// and crossing, the event log, status, configuration and the register slave.

module xtrig_matrix
  import cmn_pkg::*;
  import xtrig_pkg::*;
#(
    parameter  int unsigned        PORTS      = XT_PORTS,
    parameter  int unsigned        CHANNELS   = XT_CHANNELS,
    parameter  int unsigned        EXT_IN     = XT_EXT_IN,
    parameter  int unsigned        EXT_OUT    = XT_EXT_OUT,
    parameter  logic        [15:0] PORT_ASYNC = XT_PORT_ASYNC,
    parameter  int unsigned        LOG_DEPTH  = XT_LOG_DEPTH,
    parameter  type                slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter  type                slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t,
    localparam int unsigned        ExtInW     = (EXT_IN > 0) ? EXT_IN : 1,
    localparam int unsigned        ExtOutW    = (EXT_OUT > 0) ? EXT_OUT : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic     [  PORTS-1:0] port_clk_i,
    // Bits of same-clock ports are unused; in the reset bridge the port reset is ANDed with
    // rst_ni (reset tree) and clears a synchronizer: no use in synchronous logic.
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_off SYNCASYNCNET
    input  logic     [  PORTS-1:0] port_rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [  PORTS-1:0] port_trig_i,
    input  logic     [  PORTS-1:0] port_fault_i,
    output logic     [  PORTS-1:0] port_trig_o,
    input  logic     [ ExtInW-1:0] ext_i,
    output logic     [ExtOutW-1:0] ext_o,
    input  slv_req_t               slv_req_i,
    output logic                   slv_gnt_o,
    output slv_rsp_t               slv_rsp_o,
    output logic                   fault_o,
    output logic                   irq_o
);

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if (PORTS < 2 || PORTS > XT_MAX_PORTS) begin : gen_bad_ports
    $fatal(1, "xtrig_matrix: PORTS must be 2 to 16");
  end
  if (CHANNELS < 1 || CHANNELS > XT_MAX_CHANNELS) begin : gen_bad_channels
    $fatal(1, "xtrig_matrix: CHANNELS must be 1 to 8");
  end
  if (EXT_IN > XT_MAX_EXT || EXT_OUT > XT_MAX_EXT) begin : gen_bad_ext
    $fatal(1, "xtrig_matrix: EXT_IN and EXT_OUT must be 0 to 4");
  end
  if (LOG_DEPTH < 2 || LOG_DEPTH > XT_MAX_LOG_DEPTH || (LOG_DEPTH & (LOG_DEPTH - 1)) != 0)
  begin : gen_bad_depth
    $fatal(1, "xtrig_matrix: LOG_DEPTH must be a power of two from 2 to 64");
  end
  if ((32'(PORT_ASYNC) >> PORTS) != 0) begin : gen_bad_async
    $fatal(1, "xtrig_matrix: PORT_ASYNC has a bit set at or above PORTS");
  end

  localparam int unsigned PosW = $clog2(LOG_DEPTH);

  // -----------------------------------------------------------------------------------------
  // Time base, configuration and the register slave's commands
  // -----------------------------------------------------------------------------------------
  logic        [  CMN_TIME_W-1:0] time_now;
  logic                           time_load;
  logic        [  CMN_TIME_W-1:0] time_load_value;
  logic                           cmd_commit;
  logic                           cmd_cancel;
  logic                           cmd_clear;
  logic                           cmd_rearm;
  logic        [    CHANNELS-1:0] sw_pulse;
  logic        [XT_NUM_CODES-1:0] sticky_clr;
  logic                           stg_we;
  xtrig_cfg_t                     stg_cfg;
  xtrig_cfg_t                     staged;
  xtrig_cfg_t                     active;
  cmn_commit_e                    commit_state;
  logic        [ XT_REASON_W-1:0] commit_reason;
  logic                           reject_err;
  logic                           commit_pending;
  logic        [   CMN_EVT_W-1:0] land_count;
  logic                           landed;
  logic                           rejected;

  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_load_value),
      .time_o      (time_now)
  );

  xtrig_cfg #(
      .PORTS    (PORTS),
      .CHANNELS (CHANNELS),
      .EXT_IN   (EXT_IN),
      .EXT_OUT  (EXT_OUT),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we),
      .stg_cfg_i   (stg_cfg),
      .commit_i    (cmd_commit),
      .cancel_i    (cmd_cancel),
      .clear_i     (cmd_clear),
      .staged_o    (staged),
      .active_o    (active),
      .state_o     (commit_state),
      .reason_o    (commit_reason),
      .reject_err_o(reject_err),
      .pending_o   (commit_pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  // -----------------------------------------------------------------------------------------
  // Ports: reset bridges and front ends
  // -----------------------------------------------------------------------------------------
  logic [PORTS-1:0]                 prst_n;
  logic [PORTS-1:0]                 port_up;
  logic [PORTS-1:0]                 trig_ev;
  logic [PORTS-1:0]                 fault_ev;
  logic [PORTS-1:0][XT_MERGE_W-1:0] merged;

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    logic [XT_KINDS-1:0] evt;

    if (PORT_ASYNC[port]) begin : gen_bridge
      xtrig_port_rst u_rst (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .port_clk_i (port_clk_i[port]),
          .port_rst_ni(port_rst_ni[port]),
          .prst_no    (prst_n[port]),
          .port_up_o  (port_up[port])
      );
    end else begin : gen_same_clock
      // A same-clock port is up with the matrix; its own clock and reset are not used.
      logic port_up_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          port_up_q <= 1'b0;
        end else begin
          port_up_q <= 1'b1;
        end
      end

      assign prst_n[port]  = rst_ni;
      assign port_up[port] = port_up_q;
    end

    xtrig_port_in #(
        .ASYNC(PORT_ASYNC[port])
    ) u_in (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_clk_i(port_clk_i[port]),
        .prst_ni   (prst_n[port]),
        .port_clr_i(!port_up[port]),
        .trig_i    (port_trig_i[port]),
        .fault_i   (port_fault_i[port]),
        .evt_o     (evt),
        .merged_o  (merged[port])
    );

    assign trig_ev[port]  = evt[XT_KIND_TRIG];
    assign fault_ev[port] = evt[XT_KIND_FAULT];
  end

  // -----------------------------------------------------------------------------------------
  // External inputs
  // -----------------------------------------------------------------------------------------
  logic [ExtInW-1:0] ext_ev;

  if (EXT_IN > 0) begin : gen_ext_in
    for (genvar ext = 0; ext < EXT_IN; ext++) begin : gen_input
      xtrig_ext_in u_ext (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .ext_i    (ext_i[ext]),
          .filter_i (active.ext_filter),
          .rise_en_i(active.ext_rise[ext]),
          .fall_en_i(active.ext_fall[ext]),
          .evt_o    (ext_ev[ext])
      );
    end
  end else begin : gen_no_ext_in
    // The one bit of ext_i that exists at EXT_IN 0 is ignored.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_ext;
    assign unused_ext = ext_i[0];
    // verilator lint_on UNUSEDSIGNAL
    assign ext_ev = '0;
  end

  // -----------------------------------------------------------------------------------------
  // Map stage
  // -----------------------------------------------------------------------------------------
  logic [     CHANNELS-1:0] chan;
  logic [PORTS+ExtOutW-1:0] req;
  logic                     event_cycle;

  xtrig_core #(
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .EXT_IN  (EXT_IN),
      .EXT_OUT (EXT_OUT)
  ) u_core (
      .trig_ev_i (trig_ev),
      .fault_ev_i(fault_ev),
      .ext_ev_i  (ext_ev),
      .sw_i      (sw_pulse),
      .cfg_i     (active),
      .chan_o    (chan),
      .req_o     (req),
      .any_o     (event_cycle)
  );

  // -----------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------
  logic [XT_NUM_OUT-1:0]      spent;
  logic [XT_NUM_OUT-1:0]      fired;
  logic [XT_NUM_OUT-1:0][1:0] out_merged;
  logic [     PORTS-1:0]      port_trig;

  for (genvar port = 0; port < PORTS; port++) begin : gen_port_out
    xtrig_out #(
        .ASYNC(PORT_ASYNC[port])
    ) u_out (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_clk_i(port_clk_i[port]),
        .prst_ni   (prst_n[port]),
        .port_up_i (PORT_ASYNC[port] ? port_up[port] : 1'b1),
        .req_i     (req[port]),
        .delay_i   (active.out_delay[port]),
        .oneshot_i (active.out_oneshot[port]),
        .rearm_i   (cmd_rearm),
        .trig_o    (port_trig[port]),
        .spent_o   (spent[port]),
        .fired_o   (fired[port]),
        .merged_o  (out_merged[port])
    );
  end

  for (genvar out = PORTS; out < XT_EXT_OUT_BASE; out++) begin : gen_no_port_out
    assign spent[out]      = 1'b0;
    assign fired[out]      = 1'b0;
    assign out_merged[out] = '0;
  end

  for (genvar ext = 0; ext < XT_MAX_EXT; ext++) begin : gen_ext_out
    if (ext < EXT_OUT) begin : gen_output
      xtrig_out #(
          .ASYNC(1'b0)
      ) u_out (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .port_clk_i(clk_i),
          .prst_ni   (rst_ni),
          .port_up_i (1'b1),
          .req_i     (req[PORTS+ext]),
          .delay_i   (active.out_delay[XT_EXT_OUT_BASE+ext]),
          .oneshot_i (active.out_oneshot[XT_EXT_OUT_BASE+ext]),
          .rearm_i   (cmd_rearm),
          .trig_o    (ext_o[ext]),
          .spent_o   (spent[XT_EXT_OUT_BASE+ext]),
          .fired_o   (fired[XT_EXT_OUT_BASE+ext]),
          .merged_o  (out_merged[XT_EXT_OUT_BASE+ext])
      );
    end else begin : gen_none
      assign spent[XT_EXT_OUT_BASE+ext]      = 1'b0;
      assign fired[XT_EXT_OUT_BASE+ext]      = 1'b0;
      assign out_merged[XT_EXT_OUT_BASE+ext] = '0;
    end
  end

  if (EXT_OUT == 0) begin : gen_no_ext_out
    // The one bit of ext_o that exists at EXT_OUT 0 is a constant: no output is mapped to it.
    assign ext_o = '0;
    // verilator lint_off UNUSEDSIGNAL
    logic unused_req;
    assign unused_req = req[PORTS];
    // verilator lint_on UNUSEDSIGNAL
  end

  assign port_trig_o = port_trig;

  // -----------------------------------------------------------------------------------------
  // Event log entry: the layout of the log chapter, in 32-bit words
  // -----------------------------------------------------------------------------------------
  logic [XT_ENTRY_WORDS-1:0][31:0] entry;

  always_comb begin
    entry    = '0;
    entry[0] = time_now[31:0];
    entry[1] = time_now[63:32];
    for (int port = 0; port < PORTS; port++) begin
      entry[2][port]                              = trig_ev[port];
      entry[2][16+port]                           = fault_ev[port];
      entry[XT_MERGE_WORD0+port/4][8*(port%4)+:8] = merged[port];
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      entry[3][ext] = ext_ev[ext];
    end
    entry[3][8+:CHANNELS]  = sw_pulse;
    entry[3][16+:CHANNELS] = chan;
  end

  cmn_hist_e                  log_state;
  logic      [        PosW:0] log_valid;
  logic                       log_lost;
  logic                       log_full;
  logic                       log_frozen;
  logic                       log_first;
  logic                       log_rd_req;
  logic      [      PosW-1:0] log_rd_index;
  logic      [XT_ENTRY_W-1:0] log_rdata;

  xtrig_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_i      (event_cycle),
      .entry_i   (entry),
      .freeze_i  (active.log_freeze),
      .rearm_i   (cmd_rearm),
      .rd_req_i  (log_rd_req),
      .rd_index_i(log_rd_index),
      .rd_data_o (log_rdata),
      .state_o   (log_state),
      .valid_o   (log_valid),
      .lost_o    (log_lost),
      .full_o    (log_full),
      .frozen_o  (log_frozen),
      .first_o   (log_first)
  );

  // -----------------------------------------------------------------------------------------
  // Status
  // -----------------------------------------------------------------------------------------
  logic [XT_NUM_CODES-1:0] fault_vec;
  logic                    in_merged_any;
  logic                    merge_sat_any;
  logic                    out_merged_any;

  always_comb begin
    in_merged_any  = 1'b0;
    merge_sat_any  = 1'b0;
    out_merged_any = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      in_merged_any = in_merged_any || (merged[port] != '0);
      merge_sat_any = merge_sat_any || (merged[port] == XT_MERGE_MAX);
    end
    for (int out = 0; out < XT_NUM_OUT; out++) begin
      out_merged_any = out_merged_any || (out_merged[out] != '0);
    end
    fault_vec                  = '0;
    fault_vec[XT_F_LOG_FULL]   = log_full;
    fault_vec[XT_F_IN_MERGED]  = in_merged_any;
    fault_vec[XT_F_OUT_MERGED] = out_merged_any;
    fault_vec[XT_F_MERGE_SAT]  = merge_sat_any;
  end

  logic [XT_NUM_CODES-1:0]                 sticky;
  logic [XT_NUM_CODES-1:0][ CMN_EVT_W-1:0] fault_count;
  logic                                    fv_valid;
  logic [XT_NUM_CODES-1:0]                 fv_rec;
  logic [  CMN_TIME_W-1:0]                 fv_time;
  logic                                    fault_any;
  logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_trig_count;
  logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_fault_count;
  logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_merged_count;
  logic [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_fired_count;
  logic [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_merged_count;
  logic [       PORTS-1:0]                 first_valid;
  logic [       PORTS-1:0][CMN_TIME_W-1:0] first_time;

  xtrig_status #(
      .PORTS  (PORTS),
      .EXT_OUT(EXT_OUT)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (cmd_clear),
      .sticky_clr_i (sticky_clr),
      .fault_en_i   (active.fault_en),
      .fault_i      (fault_vec),
      .time_i       (time_now),
      .trig_ev_i    (trig_ev),
      .fault_ev_i   (fault_ev),
      .merged_i     (merged),
      .fired_i      (fired),
      .out_merged_i (out_merged),
      .sticky_o     (sticky),
      .fault_count_o(fault_count),
      .fv_valid_o   (fv_valid),
      .fv_rec_o     (fv_rec),
      .fv_time_o    (fv_time),
      .fault_pin_o  (fault_o),
      .any_o        (fault_any),
      .in_trig_o    (in_trig_count),
      .in_fault_o   (in_fault_count),
      .in_merged_o  (in_merged_count),
      .out_fired_o  (out_fired_count),
      .out_merged_o (out_merged_count),
      .first_valid_o(first_valid),
      .first_time_o (first_time)
  );

  // -----------------------------------------------------------------------------------------
  // Register slave
  // -----------------------------------------------------------------------------------------
  xtrig_slave #(
      .PORTS     (PORTS),
      .CHANNELS  (CHANNELS),
      .EXT_IN    (EXT_IN),
      .EXT_OUT   (EXT_OUT),
      .PORT_ASYNC(PORT_ASYNC),
      .LOG_DEPTH (LOG_DEPTH),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_slave (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slv_req_i        (slv_req_i),
      .slv_gnt_o        (slv_gnt_o),
      .slv_rsp_o        (slv_rsp_o),
      .time_i           (time_now),
      .time_load_o      (time_load),
      .time_load_value_o(time_load_value),
      .cmd_commit_o     (cmd_commit),
      .cmd_cancel_o     (cmd_cancel),
      .cmd_clear_o      (cmd_clear),
      .cmd_rearm_o      (cmd_rearm),
      .sw_pulse_o       (sw_pulse),
      .sticky_clr_o     (sticky_clr),
      .stg_we_o         (stg_we),
      .stg_cfg_o        (stg_cfg),
      .staged_i         (staged),
      .active_i         (active),
      .commit_state_i   (commit_state),
      .commit_reason_i  (commit_reason),
      .reject_err_i     (reject_err),
      .commit_pending_i (commit_pending),
      .land_count_i     (land_count),
      .sticky_i         (sticky),
      .fault_count_i    (fault_count),
      .fv_valid_i       (fv_valid),
      .fv_rec_i         (fv_rec),
      .fv_time_i        (fv_time),
      .fault_pin_i      (fault_o),
      .log_state_i      (log_state),
      .log_valid_i      (log_valid),
      .log_lost_i       (log_lost),
      .log_rd_req_o     (log_rd_req),
      .log_rd_index_o   (log_rd_index),
      .log_rdata_i      (log_rdata),
      .port_up_i        (port_up),
      .spent_i          (spent),
      .first_valid_i    (first_valid),
      .first_time_i     (first_time),
      .in_trig_i        (in_trig_count),
      .in_fault_i       (in_fault_count),
      .in_merged_i      (in_merged_count),
      .out_fired_i      (out_fired_count),
      .out_merged_i     (out_merged_count),
      .evt_fault_i      (fault_any),
      .evt_frozen_i     (log_frozen),
      .evt_landed_i     (landed),
      .evt_rejected_i   (rejected),
      .evt_first_i      (log_first),
      .irq_o            (irq_o)
  );

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The active copy changes only at a landing edge: every map stage uses one set. An event
  // of a port that is down never reaches the map stage.
  a_one_config_per_cycle :
  assert property (!landed |=> $stable(active));
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_asserts
    a_no_event_while_down :
    assert property (!port_up[port] |-> !trig_ev[port] && !fault_ev[port]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
