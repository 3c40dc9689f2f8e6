// tcomp_pack_ref: reference bookkeeping of the packer's contract, shared by its formal
// harness and its simulation bind: the bundle totals on their way to the P stage, the leaky
// bucket of the window bound at P, and the bits a P cycle takes in.

module tcomp_pack_ref #(
    parameter int unsigned WORD_W = 128,
    parameter int unsigned LEN_W = 9,
    parameter int unsigned BUCKET_W = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                bnd_valid_i,
    input  logic [   LEN_W-1:0] bnd_total_i,
    output logic [   LEN_W-1:0] p_total_o,
    output logic [BUCKET_W-1:0] bucket_o
);

  // Totals given in cycle t are taken in by the P stage in t + 2; a clear drops the ones in
  // flight, the one given in its own cycle included.
  logic [LEN_W-1:0] o_total_q;
  logic [LEN_W-1:0] s_total_q;
  logic [BUCKET_W-1:0] bucket_q;
  logic [BUCKET_W:0] bucket_sum;

  assign p_total_o  = s_total_q;
  assign bucket_sum = (BUCKET_W + 1)'(bucket_q) + (BUCKET_W + 1)'(s_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_total_q <= '0;
      s_total_q <= '0;
      bucket_q  <= '0;
    end else if (clear_i) begin
      o_total_q <= '0;
      s_total_q <= '0;
      bucket_q  <= '0;
    end else begin
      o_total_q <= bnd_valid_i ? bnd_total_i : '0;
      s_total_q <= o_total_q;
      // Lindley recursion: the largest excess of the bits taken in over WORD_W per cycle,
      // over every window ending now.
      bucket_q  <= (bucket_sum > (BUCKET_W + 1)'(WORD_W))
          ? BUCKET_W'(bucket_sum - (BUCKET_W + 1)'(WORD_W)) : '0;
    end
  end

  assign bucket_o = bucket_q;

endmodule
