// xtrig_port_in: front end of one instrument port: the pins into flops, rising-edge detection
// of trig and fault, and the delivery of the event kinds into clk_i: registered once for a
// same-clock port, through the merge and a handshake crossing for an asynchronous one.

module xtrig_port_in
  import xtrig_pkg::*;
#(
    parameter bit ASYNC = 1'b0
) (
    input  logic                  clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  port_clk_i,
    input  logic                  prst_ni,
    input  logic                  port_clr_i,
    input  logic                  trig_i,
    input  logic                  fault_i,
    output logic [  XT_KINDS-1:0] evt_o,
    output logic [XT_MERGE_W-1:0] merged_o
);

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
`endif

  if (ASYNC) begin : gen_async
    // Port domain: pins into flops, edge detection, merge while the crossing is busy.
    logic                  trig_q;
    logic                  fault_q;
    logic                  trig_prev_q;
    logic                  fault_prev_q;
    logic [  XT_KINDS-1:0] evt;
    logic                  ready;
    logic                  launch;
    logic [  XT_KINDS-1:0] kinds;
    logic [XT_MERGE_W-1:0] count;
    logic [  XT_KINDS-1:0] pend;
    logic                  dst_valid;
    logic [  XT_KINDS-1:0] dst_kinds;
    logic [XT_MERGE_W-1:0] dst_count;

    always_ff @(posedge port_clk_i or negedge prst_ni) begin
      if (!prst_ni) begin
        trig_q       <= 1'b0;
        fault_q      <= 1'b0;
        trig_prev_q  <= 1'b0;
        fault_prev_q <= 1'b0;
      end else begin
        trig_q       <= trig_i;
        fault_q      <= fault_i;
        trig_prev_q  <= trig_q;
        fault_prev_q <= fault_q;
      end
    end

    always_comb begin
      evt                = '0;
      evt[XT_KIND_TRIG]  = trig_q && !trig_prev_q;
      evt[XT_KIND_FAULT] = fault_q && !fault_prev_q;
    end

    xtrig_evt_merge #(
        .KINDS  (XT_KINDS),
        .COUNT_W(XT_MERGE_W)
    ) u_merge (
        .clk_i   (port_clk_i),
        .rst_ni  (prst_ni),
        .evt_i   (evt),
        .ready_i (ready),
        .launch_o(launch),
        .kinds_o (kinds),
        .count_o (count),
        .pend_o  (pend)
    );

    cmn_hs_cross #(
        .DATA_W(XT_KINDS + XT_MERGE_W)
    ) u_cross (
        .src_clk_i  (port_clk_i),
        .src_rst_ni (prst_ni),
        .src_clr_i  (1'b0),
        .src_valid_i(kinds != '0),
        .src_ready_o(ready),
        .src_data_i ({count, kinds}),
        .dst_clk_i  (clk_i),
        .dst_rst_ni (rst_ni),
        .dst_clr_i  (port_clr_i),
        .dst_valid_o(dst_valid),
        .dst_data_o ({dst_count, dst_kinds})
    );

    // The crossing's data is zero outside its valid cycle, so it is the map stage's input.
    assign evt_o    = dst_kinds;
    assign merged_o = dst_count;

`ifndef SYNTHESIS
    // verilator lint_off PROCASSINIT
    bit port_rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
    // verilator lint_on PROCASSINIT
    // A reset pulse between two edges voids the cycle's checks.
    bit port_rst_recent;  // simulation only
    always @(posedge port_clk_i or negedge prst_ni) begin
      if (!prst_ni) begin
        port_rst_seen   <= 1'b1;
        port_rst_recent <= 1'b1;
      end else begin
        port_rst_recent <= 1'b0;
      end
    end
    // verilator lint_off SYNCASYNCNET
    // Every transfer carries a kind; the merge launches exactly when the crossing does.
    a_valid_has_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen)
                     dst_valid |-> dst_kinds != '0);
    a_launch_is_cross :
    assert property (@(posedge port_clk_i) disable iff (!prst_ni || !port_rst_seen || port_rst_recent)
                     launch == ((kinds != '0) && ready));
    a_pend_known :
    assert property (@(posedge port_clk_i) disable iff (!prst_ni || !port_rst_seen || port_rst_recent) !$isunknown(
        pend
    ));
    // verilator lint_on SYNCASYNCNET
`endif
  end else begin : gen_sync
    // Same-clock port: the pins into clk_i flops, edge detection straight into the map stage.
    logic trig_q;
    logic fault_q;
    logic trig_prev_q;
    logic fault_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trig_q       <= 1'b0;
        fault_q      <= 1'b0;
        trig_prev_q  <= 1'b0;
        fault_prev_q <= 1'b0;
      end else begin
        trig_q       <= trig_i;
        fault_q      <= fault_i;
        trig_prev_q  <= trig_q;
        fault_prev_q <= fault_q;
      end
    end

    always_comb begin
      evt_o                = '0;
      evt_o[XT_KIND_TRIG]  = trig_q && !trig_prev_q;
      evt_o[XT_KIND_FAULT] = fault_q && !fault_prev_q;
    end
    assign merged_o = '0;

    // A same-clock port has no clock, reset or crossing of its own.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_port;
    assign unused_port = ^{port_clk_i, prst_ni, port_clr_i};
    // verilator lint_on UNUSEDSIGNAL
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // A merged count comes only with a delivered kind.
  a_count_has_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen)
                   merged_o != '0 |-> evt_o != '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
