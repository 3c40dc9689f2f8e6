// axi4_strb_sum: strobe summary of a W beat: any lane set, the lowest and the highest set
// lane. Two priority encoders built as balanced trees, so their depth grows with the log of
// the strobe width (7 levels at 1024 data bits).

module axi4_strb_sum
  import axi4_pkg::*;
#(
    parameter int unsigned STRB_W = 8
) (
    input  logic           [STRB_W-1:0] strb_i,
    output axi4_strb_sum_t              sum_o
);

  localparam int unsigned Levels = $clog2(STRB_W);

  if (STRB_W < 4 || STRB_W > 128 || (STRB_W & (STRB_W - 1)) != 0) begin : gen_bad_strb_w
    $fatal(1, "axi4_strb_sum: STRB_W must be a power of two from 4 to 128");
  end

  // Level l holds STRB_W >> l nodes; node n of level l covers lanes [n << l, (n + 1) << l).
  logic [Levels:0][STRB_W-1:0]                any_tree;
  logic [Levels:0][STRB_W-1:0][AX_LANE_W-1:0] first_tree;
  logic [Levels:0][STRB_W-1:0][AX_LANE_W-1:0] last_tree;

  always_comb begin
    any_tree   = '0;
    first_tree = '0;
    last_tree  = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      any_tree[0][lane] = strb_i[lane];
    end
    for (int level = 1; level <= Levels; level++) begin
      for (int node = 0; node < (STRB_W >> level); node++) begin
        any_tree[level][node] = any_tree[level-1][2*node] | any_tree[level-1][2*node+1];
        // Lowest set lane: the low half wins; highest: the high half wins.
        first_tree[level][node] = any_tree[level-1][2*node] ? first_tree[level-1][2*node] :
            (first_tree[level-1][2*node+1] | AX_LANE_W'(1 << (level - 1)));
        last_tree[level][node] = any_tree[level-1][2*node+1] ?
            (last_tree[level-1][2*node+1] | AX_LANE_W'(1 << (level - 1))) :
            last_tree[level-1][2*node];
      end
    end
  end

  // An empty strobe summarises as lanes 0, so the summary is a function of the strobe alone.
  assign sum_o.any   = any_tree[Levels][0];
  assign sum_o.first = any_tree[Levels][0] ? first_tree[Levels][0] : '0;
  assign sum_o.last  = any_tree[Levels][0] ? last_tree[Levels][0] : '0;

`ifndef SYNTHESIS
  // The lanes found are set, and no lane outside them is.
  always_comb begin
    if (sum_o.any) begin
      a_first_set : assert (strb_i[sum_o.first[Levels-1:0]]);
      a_last_set : assert (strb_i[sum_o.last[Levels-1:0]]);
    end
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (strb_i[lane]) begin
        a_inside : assert (sum_o.any && lane >= sum_o.first && lane <= sum_o.last);
      end
    end
  end
`endif

endmodule
