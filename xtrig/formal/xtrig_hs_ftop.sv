// xtrig_hs_ftop: proof harness of the handshake crossing alone: both clocks, the source's
// offers and payload are free; both sides start in reset. The task "clean" keeps both resets
// high after the start; the task "resets" leaves them free.

module xtrig_hs_ftop #(
    parameter int unsigned DATA_W = 3,
    parameter bit FREE_RESETS = 1'b0
) (
    input logic              src_clk_i,
    input logic              src_rst_ni,
    input logic              src_clr_i,
    input logic              src_valid_i,
    input logic [DATA_W-1:0] src_data_i,
    input logic              dst_clk_i,
    input logic              dst_rst_ni,
    input logic              dst_clr_i
);

  logic              src_ready;
  logic              dst_valid;
  logic [DATA_W-1:0] dst_data;

  cmn_hs_cross #(
      .DATA_W(DATA_W)
  ) u_cross (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_clr_i  (src_clr_i),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_clr_i  (dst_clr_i),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  // Both sides start in reset, together.
  logic f_started = 1'b0;
  always_ff @(posedge src_clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!src_rst_ni && !dst_rst_ni);
    end else if (!FREE_RESETS) begin
      assume (src_rst_ni && dst_rst_ni);
    end
    // The clears are the matrix's tool for a reset of the other domain; the proof of the
    // crossing alone covers its own resets (xtrig_port_in_ftop covers the clears as the matrix
    // drives them).
    assume (!src_clr_i && !dst_clr_i);
  end

  // Reachability: a transfer delivered, and a second one after it.
  logic [1:0] f_deliveries = 2'd0;
  always_ff @(posedge dst_clk_i) begin
    if (dst_valid && f_deliveries != 2'd3) f_deliveries <= f_deliveries + 2'd1;
  end
  always_comb begin
    cover (dst_valid);
    cover (f_deliveries == 2'd2);
  end

endmodule

// The crossing's properties (the benches bind them through xtrig_binds.sv).
bind cmn_hs_cross xtrig_hs_props #(.DATA_W(DATA_W)) u_hs_props (.*);
