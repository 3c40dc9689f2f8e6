// snap_seg_tb: bench harness of three snap_seg builds side by side: 1 bit at CHAIN_W 1, 33 bits
// at CHAIN_W 8 and 512 bits at CHAIN_W 32, each with its own ports, the token flattened.

module snap_seg_tb (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [  0:0] data_a_i,
    input  logic [ 11:0] ctl_a_i,
    input  logic [  0:0] chain_a_i,
    output logic [ 11:0] ctl_a_o,
    output logic [  0:0] chain_a_o,
    input  logic [ 32:0] data_b_i,
    input  logic [ 11:0] ctl_b_i,
    input  logic [  7:0] chain_b_i,
    output logic [ 11:0] ctl_b_o,
    output logic [  7:0] chain_b_o,
    input  logic [511:0] data_c_i,
    input  logic [ 11:0] ctl_c_i,
    input  logic [ 31:0] chain_c_i,
    output logic [ 11:0] ctl_c_o,
    output logic [ 31:0] chain_c_o
);

  snap_pkg::snap_ctl_t ctl_a;
  snap_pkg::snap_ctl_t ctl_b;
  snap_pkg::snap_ctl_t ctl_c;

  snap_seg #(
      .CHAIN_W(1),
      .SEG_W  (1),
      .SEG_ID (8'hA1)
  ) u_seg_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_a_i),
      .ctl_i  (snap_pkg::snap_ctl_t'(ctl_a_i)),
      .chain_i(chain_a_i),
      .ctl_o  (ctl_a),
      .chain_o(chain_a_o)
  );

  snap_seg #(
      .CHAIN_W(8),
      .SEG_W  (33),
      .SEG_ID (8'hB2)
  ) u_seg_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_b_i),
      .ctl_i  (snap_pkg::snap_ctl_t'(ctl_b_i)),
      .chain_i(chain_b_i),
      .ctl_o  (ctl_b),
      .chain_o(chain_b_o)
  );

  snap_seg #(
      .CHAIN_W(32),
      .SEG_W  (512),
      .SEG_ID (8'hC3)
  ) u_seg_c (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_c_i),
      .ctl_i  (snap_pkg::snap_ctl_t'(ctl_c_i)),
      .chain_i(chain_c_i),
      .ctl_o  (ctl_c),
      .chain_o(chain_c_o)
  );

  assign ctl_a_o = ctl_a;
  assign ctl_b_o = ctl_b;
  assign ctl_c_o = ctl_c;

endmodule
