// sp_cfg_seq_ftop: proof harness of safe reconfiguration. The configuration shadow and the
// trigger sequencer wired as in survey_probe; every other input is free.

module sp_cfg_seq_ftop
  import survey_probe_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     stg_we_i,
    input cfg_t                     stg_cfg_i,
    input logic                     commit_i,
    input logic                     cancel_i,
    input logic                     clear_i,
    input tap_t                     tap_i,
    input logic [SP_NUM_FAULTS-1:0] fault_i,
    input logic                     eval_i,
    input logic                     sw_trig_i,
    input logic                     arm_i
);

  cfg_t           cfg_active;
  cfg_t           cfg_next;
  cfg_t           cfg_staged;
  logic           idle_next;
  logic           fire;
  logic           trig;
  seq_status_t    seq_status;
  commit_status_t commit_status;
  logic           landed;
  logic           rejected;

  sp_cfg_shadow u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stg_we_i   (stg_we_i),
      .stg_cfg_i  (stg_cfg_i),
      .commit_i   (commit_i),
      .cancel_i   (cancel_i),
      .clear_i    (clear_i),
      .idle_next_i(idle_next),
      .staged_o   (cfg_staged),
      .active_o   (cfg_active),
      .next_o     (cfg_next),
      .status_o   (commit_status),
      .landed_o   (landed),
      .rejected_o (rejected)
  );

  // The time only feeds the trigger timestamp, which no property here reads.
  sp_trig_seq u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_active),
      .tap_i      (tap_i),
      .fault_i    (fault_i),
      .eval_i     (eval_i),
      .sw_trig_i  (sw_trig_i),
      .arm_i      (arm_i),
      .clear_i    (clear_i),
      .ts_i       ('0),
      .fire_o     (fire),
      .trig_o     (trig),
      .idle_next_o(idle_next),
      .status_o   (seq_status)
  );

endmodule
