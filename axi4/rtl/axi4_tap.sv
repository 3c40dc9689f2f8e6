// axi4_tap: stage T of the AXI4 checker bank. Every watched signal of the five channels, the
// watched ARESETn and the external trigger land in a flop with no logic in front of them.

module axi4_tap #(
    parameter type aw_chan_t = axi4_pkg::axi4_aw_t,
    parameter type w_chan_t  = axi4_pkg::axi4_w_t,
    parameter type b_chan_t  = axi4_pkg::axi4_b_t,
    parameter type ar_chan_t = axi4_pkg::axi4_ar_t,
    parameter type r_chan_t  = axi4_pkg::axi4_r_t
) (
    input  logic     clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic     aresetn_i,
    input  aw_chan_t aw_i,
    input  logic     awvalid_i,
    input  logic     awready_i,
    input  w_chan_t  w_i,
    input  logic     wvalid_i,
    input  logic     wready_i,
    input  b_chan_t  b_i,
    input  logic     bvalid_i,
    input  logic     bready_i,
    input  ar_chan_t ar_i,
    input  logic     arvalid_i,
    input  logic     arready_i,
    input  r_chan_t  r_i,
    input  logic     rvalid_i,
    input  logic     rready_i,
    input  logic     trig_i,
    output logic     aresetn_o,
    output aw_chan_t aw_o,
    output logic     awvalid_o,
    output logic     awready_o,
    output w_chan_t  w_o,
    output logic     wvalid_o,
    output logic     wready_o,
    output b_chan_t  b_o,
    output logic     bvalid_o,
    output logic     bready_o,
    output ar_chan_t ar_o,
    output logic     arvalid_o,
    output logic     arready_o,
    output r_chan_t  r_o,
    output logic     rvalid_o,
    output logic     rready_o,
    output logic     trig_o
);

  // Control bits are reset so that a reset of the block never shows a handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
      awready_o <= 1'b0;
      wvalid_o  <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bready_o  <= 1'b0;
      arvalid_o <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rready_o  <= 1'b0;
      trig_o    <= 1'b0;
    end else begin
      awvalid_o <= awvalid_i;
      awready_o <= awready_i;
      wvalid_o  <= wvalid_i;
      wready_o  <= wready_i;
      bvalid_o  <= bvalid_i;
      bready_o  <= bready_i;
      arvalid_o <= arvalid_i;
      arready_o <= arready_i;
      rvalid_o  <= rvalid_i;
      rready_o  <= rready_i;
      trig_o    <= trig_i;
    end
  end

  // The watched ARESETn is sampled at every edge, through the block's own reset too: the first
  // cycle after that reset then knows whether the interface was in reset in the cycle before
  // (VALID just after ARESETn), and an interface held in reset across the block's reset
  // synchronises the trackers at once.
  always_ff @(posedge clk_i) begin
    aresetn_o <= aresetn_i;
  end

  // Payloads are data: not reset, only used when their VALID flop is high.
  always_ff @(posedge clk_i) begin
    aw_o <= aw_i;
    w_o  <= w_i;
    b_o  <= b_i;
    ar_o <= ar_i;
    r_o  <= r_i;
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

  // The tap is a pure register stage.
  a_tap_valid :
  assert property (1'b1 |=> {awvalid_o, wvalid_o, bvalid_o, arvalid_o, rvalid_o} == $past(
      {awvalid_i, wvalid_i, bvalid_i, arvalid_i, rvalid_i}
  ));
  a_tap_ready :
  assert property (1'b1 |=> {awready_o, wready_o, bready_o, arready_o, rready_o} == $past(
      {awready_i, wready_i, bready_i, arready_i, rready_i}
  ));
  a_tap_reset :
  assert property (1'b1 |=> aresetn_o == $past(aresetn_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
