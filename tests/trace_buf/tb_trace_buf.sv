// Bench wrapper of sp_trace_buf: same ports and parameters. Holds the unit's reset low until the
// bench has taken over the pins, so that random initial port values seen by the simulator's
// first evaluation (a clock edge at time 0 with rst_ni high) cannot reach the assertions.
module tb_trace_buf
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter bit          AUTO_ARM    = SP_AUTO_ARM
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  tap_t                                tap_i,
    input  logic            [SP_NUM_FAULTS-1:0] fault_i,
    input  logic                                fire_i,
    input  logic            [   SP_STAGE_W-1:0] stage_i,
    input  logic            [    SP_TIME_W-1:0] ts_i,
    input  cfg_t                                cfg_i,
    input  logic                                arm_i,
    input  logic                                disarm_i,
    output logic                                eval_o,
    output buf_status_t                         status_o,
    output logic                                done_o,
    input  logic                                rd_req_i,
    input  logic            [     SP_POS_W-1:0] rd_index_i,
    output rec_t                                rd_data_o
);

  // Written to 1 by the bench once it drives the pins; 0 before the first evaluation.
  logic bench_ready;
  initial bench_ready = 1'b0;

  logic unit_rst_n;
  assign unit_rst_n = rst_ni && bench_ready;

  sp_trace_buf #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .AUTO_ARM   (AUTO_ARM)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (unit_rst_n),
      .tap_i     (tap_i),
      .fault_i   (fault_i),
      .fire_i    (fire_i),
      .stage_i   (stage_i),
      .ts_i      (ts_i),
      .cfg_i     (cfg_i),
      .arm_i     (arm_i),
      .disarm_i  (disarm_i),
      .eval_o    (eval_o),
      .status_o  (status_o),
      .done_o    (done_o),
      .rd_req_i  (rd_req_i),
      .rd_index_i(rd_index_i),
      .rd_data_o (rd_data_o)
  );

endmodule
