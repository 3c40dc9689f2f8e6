// cdc_tb: bench harness of the common crossing pieces: two cmn_sync (reset values 0 and 1) on
// the destination clock, and one cmn_hs_cross from the source to the destination clock.

module cdc_tb #(
    parameter int unsigned DATA_W = 8
) (
    input  logic              src_clk_i,
    input  logic              src_rst_ni,
    input  logic              dst_clk_i,
    input  logic              dst_rst_ni,
    input  logic              sync_d_i,
    output logic              sync0_q_o,
    output logic              sync1_q_o,
    input  logic              src_clr_i,
    input  logic              src_valid_i,
    output logic              src_ready_o,
    input  logic [DATA_W-1:0] src_data_i,
    input  logic              dst_clr_i,
    output logic              dst_valid_o,
    output logic [DATA_W-1:0] dst_data_o
);

  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync0 (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (sync_d_i),
      .q_o   (sync0_q_o)
  );

  cmn_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync1 (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (sync_d_i),
      .q_o   (sync1_q_o)
  );

  cmn_hs_cross #(
      .DATA_W(DATA_W)
  ) u_cross (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_clr_i  (src_clr_i),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_clr_i  (dst_clr_i),
      .dst_valid_o(dst_valid_o),
      .dst_data_o (dst_data_o)
  );

endmodule
