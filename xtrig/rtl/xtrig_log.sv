// xtrig_log: the event log of the cross-trigger matrix: one entry per clk_i cycle with an
// event, in flops, linear from the first event since reset or REARM, frozen LOG_FREEZE entries
// after it, readable while frozen through the register front end's RAM path.

module xtrig_log
  import cmn_pkg::*;
  import xtrig_pkg::*;
#(
    parameter  int unsigned LOG_DEPTH = XT_LOG_DEPTH,
    localparam int unsigned PosW      = $clog2(LOG_DEPTH)
) (
    input  logic                       clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       wr_i,
    input  logic      [XT_ENTRY_W-1:0] entry_i,
    input  logic      [           7:0] freeze_i,
    input  logic                       rearm_i,
    input  logic                       rd_req_i,
    input  logic      [      PosW-1:0] rd_index_i,
    output logic      [XT_ENTRY_W-1:0] rd_data_o,
    output cmn_hist_e                  state_o,
    output logic      [        PosW:0] valid_o,
    output logic                       lost_o,
    output logic                       full_o,
    output logic                       frozen_o,
    output logic                       first_o
);

  if (LOG_DEPTH < 2 || LOG_DEPTH > XT_MAX_LOG_DEPTH || (LOG_DEPTH & (LOG_DEPTH - 1)) != 0)
  begin : gen_bad_depth
    $fatal(1, "xtrig_log: LOG_DEPTH must be a power of two from 2 to 64");
  end

  cmn_hist_e          state_q;
  cmn_hist_e          state_d;
  cmn_hist_e          state_now;
  logic      [PosW:0] valid_q;
  logic      [PosW:0] count_now;
  logic               lost_q;
  logic               write;
  logic               freeze_hit;

  // REARM acts from its own cycle: its event is entry 0 of the new log.
  assign state_now  = rearm_i ? CMN_HIST_RECORDING : state_q;
  assign count_now  = rearm_i ? '0 : valid_q;
  assign write      = wr_i && (state_now != CMN_HIST_FROZEN);
  assign full_o     = wr_i && (state_now == CMN_HIST_FROZEN);
  assign freeze_hit = 9'(count_now) >= 9'(freeze_i);
  assign frozen_o   = write && freeze_hit;
  assign first_o    = write && (count_now == '0);

  always_comb begin
    state_d = state_now;
    if (write) begin
      state_d = freeze_hit ? CMN_HIST_FROZEN : CMN_HIST_POST;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CMN_HIST_RECORDING;
      valid_q <= '0;
      lost_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      valid_q <= write ? count_now + (PosW + 1)'(1) : count_now;
      lost_q  <= (lost_q && !rearm_i) || full_o;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Entries: a packed array of flops (no memory macro), written by position. Bits of the
  // layout that are always 0 at a parameter set are constant flops the synthesis removes.
  // -----------------------------------------------------------------------------------------
  logic [LOG_DEPTH-1:0][XT_ENTRY_W-1:0] entry_q;

  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < LOG_DEPTH; pos++) begin
      if (write && (count_now[PosW-1:0] == PosW'(pos))) begin
        entry_q[pos] <= entry_i;
      end
    end
  end

  // Read: the index is registered at the end of S1, the entry at the end of S2, like a RAM's
  // input flops and read data, so the front end takes it in S3.
  logic                  rd_pend_q;
  logic [      PosW-1:0] rd_index_q;
  logic [XT_ENTRY_W-1:0] rd_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
    end else begin
      rd_pend_q <= rd_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_i) begin
      rd_index_q <= rd_index_i;
    end
    if (rd_pend_q) begin
      rd_line_q <= entry_q[rd_index_q];
    end
  end

  assign rd_data_o = rd_line_q;
  assign state_o   = state_q;
  assign valid_o   = valid_q;
  assign lost_o    = lost_q;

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

  // The log never wraps: a write always has a free position (COMMIT keeps LOG_FREEZE below
  // LOG_DEPTH); reads only of held entries while frozen; nothing is written while frozen.
  a_write_in_range :
  assert property (write |-> count_now < (PosW + 1)'(LOG_DEPTH));
  a_freeze_legal :
  assert property (9'(freeze_i) < 9'(LOG_DEPTH));
  a_read_frozen :
  assert property (rd_req_i |-> state_q == CMN_HIST_FROZEN && !rearm_i);
  a_read_in_range :
  assert property (rd_req_i |-> (PosW + 1)'(rd_index_i) < valid_q);
  a_frozen_no_write :
  assert property (state_q == CMN_HIST_FROZEN && !rearm_i |-> !write);
  a_recording_empty :
  assert property (state_q == CMN_HIST_RECORDING |-> valid_q == '0);
  a_state_legal :
  assert property (state_q inside {CMN_HIST_RECORDING, CMN_HIST_POST, CMN_HIST_FROZEN});
  a_known :
  assert property (!$isunknown({wr_i, rearm_i, rd_req_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
