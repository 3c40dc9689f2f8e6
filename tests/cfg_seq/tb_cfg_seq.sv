// tb_cfg_seq: test wrapper of the configuration shadow and the trigger sequencer, wired as in
// the top level (active configuration into the sequencer, idle_next back).
// Struct ports are flat vectors and the status bundles are split into fields for the bench.

module tb_cfg_seq
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter int unsigned TRIG_STAGES = SP_TRIG_STAGES,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT,
    parameter int unsigned CNT_W = SP_CNT_W
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // configuration shadow commands and staged writes
    input  logic                     stg_we_i,
    input  logic [ $bits(cfg_t)-1:0] stg_cfg_i,
    input  logic                     commit_i,
    input  logic                     cancel_i,
    input  logic                     clear_i,
    // sequencer inputs
    input  logic [ $bits(tap_t)-1:0] tap_i,
    input  logic [SP_NUM_FAULTS-1:0] fault_i,
    input  logic                     eval_i,
    input  logic                     sw_trig_i,
    input  logic                     arm_i,
    input  logic [    SP_TIME_W-1:0] ts_i,
    // sequencer outputs
    output logic                     fire_o,
    output logic                     trig_o,
    output logic                     idle_next_o,
    output logic [   SP_STAGE_W-1:0] seq_stage_o,
    output logic [     SP_EVT_W-1:0] trig_count_o,
    output logic [    SP_TIME_W-1:0] trig_ts_o,
    // shadow outputs
    output logic [ $bits(cfg_t)-1:0] staged_o,
    output logic [ $bits(cfg_t)-1:0] active_o,
    output logic [ $bits(cfg_t)-1:0] next_o,
    output logic [              2:0] commit_state_o,
    output logic [              3:0] reason_o,
    output logic                     reject_err_o,
    output logic                     pending_o,
    output logic [     SP_EVT_W-1:0] land_count_o,
    output logic                     landed_o,
    output logic                     rejected_o
);

  cfg_t           active_cfg;
  cfg_t           next_cfg;
  cfg_t           staged_cfg;
  logic           idle_next;
  seq_status_t    seq_status;
  commit_status_t commit_status;

  sp_cfg_shadow #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .TRIG_STAGES(TRIG_STAGES),
      .MAX_GNT_LAT(MAX_GNT_LAT)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stg_we_i   (stg_we_i),
      .stg_cfg_i  (cfg_t'(stg_cfg_i)),
      .commit_i   (commit_i),
      .cancel_i   (cancel_i),
      .clear_i    (clear_i),
      .idle_next_i(idle_next),
      .staged_o   (staged_cfg),
      .active_o   (active_cfg),
      .next_o     (next_cfg),
      .status_o   (commit_status),
      .landed_o   (landed_o),
      .rejected_o (rejected_o)
  );

  sp_trig_seq #(
      .TRIG_STAGES(TRIG_STAGES),
      .CNT_W      (CNT_W)
  ) u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (active_cfg),
      .tap_i      (tap_t'(tap_i)),
      .fault_i    (fault_i),
      .eval_i     (eval_i),
      .sw_trig_i  (sw_trig_i),
      .arm_i      (arm_i),
      .clear_i    (clear_i),
      .ts_i       (ts_i),
      .fire_o     (fire_o),
      .trig_o     (trig_o),
      .idle_next_o(idle_next),
      .status_o   (seq_status)
  );

  assign idle_next_o    = idle_next;
  assign staged_o       = staged_cfg;
  assign active_o       = active_cfg;
  assign next_o         = next_cfg;
  assign seq_stage_o    = seq_status.stage;
  assign trig_count_o   = seq_status.trig_count;
  assign trig_ts_o      = seq_status.trig_ts;
  assign commit_state_o = commit_status.state;
  assign reason_o       = commit_status.reason;
  assign reject_err_o   = commit_status.reject_err;
  assign pending_o      = commit_status.pending;
  assign land_count_o   = commit_status.land_count;

endmodule
