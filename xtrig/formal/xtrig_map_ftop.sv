// xtrig_map_ftop: proof harness of one configuration per cycle: the configuration unit, the map
// stage and every output's one-shot and delay (same-clock outputs) wired as in xtrig_matrix
// with three ports, four channels, one external input and output. Staged writes, commands,
// events and the port-up levels are free; the proof starts in reset.

module xtrig_map_ftop
  import xtrig_pkg::*;
#(
    parameter int unsigned PORTS     = 3,
    parameter int unsigned CHANNELS  = 4,
    parameter int unsigned EXT_IN    = 1,
    parameter int unsigned EXT_OUT   = 1,
    parameter int unsigned LOG_DEPTH = 32
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           stg_we_i,
    input xtrig_cfg_t                     stg_cfg_i,
    input logic                           commit_i,
    input logic                           cancel_i,
    input logic                           clear_i,
    input logic                           rearm_i,
    input logic       [        PORTS-1:0] trig_ev_i,
    input logic       [        PORTS-1:0] fault_ev_i,
    input logic       [       EXT_IN-1:0] ext_ev_i,
    input logic       [     CHANNELS-1:0] sw_i,
    input logic       [PORTS+EXT_OUT-1:0] port_up_i
);

  localparam int unsigned NumOut = PORTS + EXT_OUT;

  xtrig_cfg_t                                  staged;
  xtrig_cfg_t                                  active;
  cmn_pkg::cmn_commit_e                        state;
  logic                 [XT_REASON_W-1:0]      reason;
  logic                                        reject_err;
  logic                                        pending;
  logic                 [           15:0]      land_count;
  logic                                        landed;
  logic                                        rejected;
  logic                 [   CHANNELS-1:0]      chan;
  logic                 [     NumOut-1:0]      req;
  logic                                        any;
  logic                 [     NumOut-1:0]      trig;
  logic                 [     NumOut-1:0]      spent;
  logic                 [     NumOut-1:0]      fired;
  logic                 [     NumOut-1:0][1:0] merged;

  xtrig_cfg #(
      .PORTS    (PORTS),
      .CHANNELS (CHANNELS),
      .EXT_IN   (EXT_IN),
      .EXT_OUT  (EXT_OUT),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we_i),
      .stg_cfg_i   (stg_cfg_i),
      .commit_i    (commit_i),
      .cancel_i    (cancel_i),
      .clear_i     (clear_i),
      .staged_o    (staged),
      .active_o    (active),
      .state_o     (state),
      .reason_o    (reason),
      .reject_err_o(reject_err),
      .pending_o   (pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  xtrig_core #(
      .PORTS   (PORTS),
      .CHANNELS(CHANNELS),
      .EXT_IN  (EXT_IN),
      .EXT_OUT (EXT_OUT)
  ) u_core (
      .trig_ev_i (trig_ev_i),
      .fault_ev_i(fault_ev_i),
      .ext_ev_i  (ext_ev_i),
      .sw_i      (sw_i),
      .cfg_i     (active),
      .chan_o    (chan),
      .req_o     (req),
      .any_o     (any)
  );

  for (genvar out = 0; out < NumOut; out++) begin : gen_out
    localparam int unsigned Slot = (out < PORTS) ? out : XT_EXT_OUT_BASE + out - PORTS;
    xtrig_out #(
        .ASYNC(1'b0)
    ) u_out (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_clk_i(1'b0),
        .prst_ni   (1'b0),
        .port_up_i (port_up_i[out]),
        .req_i     (req[out]),
        .delay_i   (active.out_delay[Slot]),
        .oneshot_i (active.out_oneshot[Slot]),
        .rearm_i   (rearm_i),
        .trig_o    (trig[out]),
        .spent_o   (spent[out]),
        .fired_o   (fired[out]),
        .merged_o  (merged[out])
    );
  end

  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) assume (!rst_ni);
  end

  // Reachability: a landing while a delay runs, an output's arrival, a merge.
  always_comb begin
    if (rst_ni) begin
      cover (landed && gen_out[0].u_out.timer_q != '0);
      cover (fired[1] && f_started);
      cover (merged[0] != '0);
    end
  end

endmodule

// The configuration's, the map stage's and the outputs' properties (the benches bind them
// through xtrig_binds.sv).
bind xtrig_cfg xtrig_cfg_props #(
    .PORTS    (PORTS),
    .CHANNELS (CHANNELS),
    .EXT_IN   (EXT_IN),
    .EXT_OUT  (EXT_OUT),
    .LOG_DEPTH(LOG_DEPTH)
) u_cfg_props (.*);
bind xtrig_core xtrig_core_props #(
    .PORTS   (PORTS),
    .CHANNELS(CHANNELS),
    .EXT_IN  (EXT_IN),
    .EXT_OUT (EXT_OUT)
) u_core_props (.*);
bind xtrig_out xtrig_out_props #(.ASYNC(ASYNC)) u_out_props (.*);
