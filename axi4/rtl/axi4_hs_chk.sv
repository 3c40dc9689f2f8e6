// axi4_hs_chk: handshake rules of one AXI4 channel, stage E: VALID held until READY, payload
// stable while waiting, VALID low in and just after the watched reset, and a bound on the
// wait for READY. Also tells the trackers which cycles are handshakes and first VALID cycles.

module axi4_hs_chk
  import axi4_pkg::*;
#(
    parameter int unsigned PAY_W = 8
) (
    input  logic                   clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   aresetn_i,
    input  logic                   valid_i,
    input  logic                   ready_i,
    input  logic [      PAY_W-1:0] payload_i,
    input  logic [   AX_EVT_W-1:0] ready_limit_i,
    output logic [AX_HS_RULES-1:0] fault_o,
    output logic                   hs_o,
    output logic                   first_o
);

  if (PAY_W < 1) begin : gen_bad_pay_w
    $fatal(1, "axi4_hs_chk: PAY_W must be at least 1");
  end

  localparam logic [AX_EVT_W-1:0] WaitMax = '1;

  logic                wait_prev_q;  // cycle N-1 was a waiting cycle
  logic                aresetn_prev_q;
  logic [   PAY_W-1:0] payload_prev_q;
  logic [AX_EVT_W-1:0] wait_cnt_q;  // waiting cycles of the current wait before this one
  logic                flagged_q;  // the current wait has been flagged
  logic                live;
  logic                waiting;
  logic [AX_EVT_W-1:0] wait_cnt_cur;
  logic                flagged_cur;
  logic                wait_reached;

  assign live    = aresetn_i && aresetn_prev_q;
  assign waiting = valid_i && !ready_i && aresetn_i;

  // The count of the current wait restarts at every first waiting cycle; the limit compare is
  // one 17-bit compare against the active configuration's flops.
  assign wait_cnt_cur = wait_prev_q ? wait_cnt_q : '0;
  assign flagged_cur = wait_prev_q && flagged_q;
  assign wait_reached = ({1'b0, wait_cnt_cur} + 17'd1) >= {1'b0, ready_limit_i};

  always_comb begin
    fault_o = '0;
    fault_o[AX_HS_VALID_DROP] = live && wait_prev_q && !valid_i;
    fault_o[AX_HS_UNSTABLE] = live && wait_prev_q && valid_i && (payload_i != payload_prev_q);
    fault_o[AX_HS_VALID_RESET] = valid_i && (!aresetn_i || !aresetn_prev_q);
    fault_o[AX_HS_READY_WAIT] = waiting && !flagged_cur && wait_reached;
  end

  assign hs_o    = valid_i && ready_i && aresetn_i;
  assign first_o = valid_i && aresetn_i && !wait_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_prev_q    <= 1'b0;
      aresetn_prev_q <= 1'b1;  // only seen in the cycle after the reset, with no VALID
      wait_cnt_q     <= '0;
      flagged_q      <= 1'b0;
    end else begin
      wait_prev_q    <= waiting;
      aresetn_prev_q <= aresetn_i;
      if (waiting) begin
        wait_cnt_q <= (wait_cnt_cur == WaitMax) ? WaitMax : wait_cnt_cur + AX_EVT_W'(1);
        flagged_q  <= flagged_cur || fault_o[AX_HS_READY_WAIT];
      end else begin
        wait_cnt_q <= '0;
        flagged_q  <= 1'b0;
      end
    end
  end

  // The payload of the previous cycle is only compared after a waiting cycle.
  always_ff @(posedge clk_i) begin
    payload_prev_q <= payload_i;
  end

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

  // A handshake and a first VALID cycle happen only outside the watched reset.
  a_hs_needs_reset_high :
  assert property (hs_o |-> aresetn_i && valid_i && ready_i);
  a_first_needs_valid :
  assert property (first_o |-> valid_i && aresetn_i);
  // A wait is flagged at most once: after its fault, no second fault until the wait ends.
  a_wait_once :
  assert property (fault_o[AX_HS_READY_WAIT] && !ready_i |=> !fault_o[AX_HS_READY_WAIT]);
  // The wait counter counts the run of waiting cycles and saturates.
  a_wait_count :
  assert property (waiting && wait_prev_q && wait_cnt_q != WaitMax |=> wait_cnt_q == $past(
      wait_cnt_q
  ) + AX_EVT_W'(1));
  a_known :
  assert property (!$isunknown({valid_i, ready_i, aresetn_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
