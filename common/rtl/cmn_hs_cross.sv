// cmn_hs_cross: four-phase request/acknowledge crossing with a bundled payload. The source
// holds the payload in flops from the launch until the acknowledge has fallen; the destination
// reads it only in the cycle of the synchronized request, through an AND with that cycle.

module cmn_hs_cross #(
    parameter int unsigned DATA_W = 1
) (
    input  logic              src_clk_i,
    // The assertions sample the resets in their disable iff; that is no synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic              src_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic              src_clr_i,
    input  logic              src_valid_i,
    output logic              src_ready_o,
    input  logic [DATA_W-1:0] src_data_i,
    input  logic              dst_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic              dst_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic              dst_clr_i,
    output logic              dst_valid_o,
    output logic [DATA_W-1:0] dst_data_o
);

  if (DATA_W < 1) begin : gen_bad_data_w
    $fatal(1, "cmn_hs_cross: DATA_W must be at least 1");
  end

  // -----------------------------------------------------------------------------------------
  // Source side. The acknowledge synchronizer resets to 1: after a reset of this side the
  // source first waits for the destination to show its acknowledge low.
  // -----------------------------------------------------------------------------------------
  logic              req_q;
  logic              ack_sync;
  logic              ack_q;  // destination side, below
  logic              launch;
  logic [DATA_W-1:0] data_q;

  assign src_ready_o = !req_q && !ack_sync && !src_clr_i;
  assign launch      = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      req_q <= 1'b0;
    end else if (src_clr_i) begin
      req_q <= 1'b0;
    end else if (launch) begin
      req_q <= 1'b1;
    end else if (req_q && ack_sync) begin
      req_q <= 1'b0;
    end
  end

  // The payload changes only at a launch, which needs the request low and the acknowledge
  // seen low: it is stable for the whole time the destination may read it.
  always_ff @(posedge src_clk_i) begin
    if (launch) begin
      data_q <= src_data_i;
    end
  end

  cmn_sync #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  // -----------------------------------------------------------------------------------------
  // Destination side. The request synchronizer and the acknowledge reset to 1: a request that
  // was up before a reset of this side is not taken; it must be seen low first.
  // -----------------------------------------------------------------------------------------
  logic req_sync;

  cmn_sync #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      ack_q <= 1'b1;
    end else begin
      ack_q <= dst_clr_i || req_sync;
    end
  end

  assign dst_valid_o = req_sync && !ack_q && !dst_clr_i;
  // The AND keeps a payload that may be changing away from every destination flop.
  assign dst_data_o  = data_q & {DATA_W{dst_valid_o}};

`ifndef SYNTHESIS
  // Assertions hold off until each side's first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit src_rst_seen = 1'b0;  // simulation-only gates; the design has no initial values
  bit dst_rst_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  // A reset pulse between two edges voids the cycle's checks: src_rst_recent is set by it and
  // cleared at the next edge.
  bit src_rst_recent;  // simulation only
  always @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_rst_seen   <= 1'b1;
      src_rst_recent <= 1'b1;
    end else begin
      src_rst_recent <= 1'b0;
    end
  end
  // A reset pulse between two edges voids the cycle's checks: dst_rst_recent is set by it and
  // cleared at the next edge.
  bit dst_rst_recent;  // simulation only
  always @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_rst_seen   <= 1'b1;
      dst_rst_recent <= 1'b1;
    end else begin
      dst_rst_recent <= 1'b0;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // Source: a launch needs ready; the request rises only at a launch; the payload holds.
  a_launch_ready :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen || src_rst_recent)
                   launch |-> !req_q && !ack_sync);
  a_req_rise_at_launch :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen || src_rst_recent)
                   !req_q && !launch |=> !req_q);
  a_payload_stable :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen || src_rst_recent)
                   !launch |=> $stable(
      data_q
  ));
  a_src_known :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen || src_rst_recent) !$isunknown(
      {src_valid_i, src_clr_i}
  ));
  // Destination: one valid cycle per request, only with the request up.
  a_one_valid :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_rst_seen || dst_rst_recent)
                   dst_valid_o |=> !dst_valid_o);
  a_valid_has_req :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_rst_seen || dst_rst_recent)
                   dst_valid_o |-> req_sync);
  a_data_zero_idle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_rst_seen || dst_rst_recent)
                   !dst_valid_o |-> dst_data_o == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
