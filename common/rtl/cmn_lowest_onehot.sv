// cmn_lowest_onehot: the lowest set bit of a vector as a one-hot. Each bit is masked by the OR
// of every bit below it, built as a prefix of log depth, so a priority select over many
// entries stays a few gate levels deep.

module cmn_lowest_onehot #(
    parameter int unsigned WIDTH = 8
) (
    input  logic [WIDTH-1:0] req_i,
    output logic [WIDTH-1:0] onehot_o,
    output logic             any_o
);

  if (WIDTH < 1) begin : gen_bad_width
    $fatal(1, "cmn_lowest_onehot: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] below;  // a bit below this one is set

  always_comb begin
    below = req_i << 1;
    for (int shift = 1; shift < WIDTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign onehot_o = req_i & ~below;
  assign any_o    = |req_i;

`ifndef SYNTHESIS
  // Deferred checks: the select has no clock, so they run once the inputs have settled. The
  // one-hot is a request bit with no request bit below it, and it exists exactly with a request.
  always_comb begin
    a_onehot : assert final ($onehot0(onehot_o) && ((onehot_o & ~req_i) == '0));
    a_any : assert final (any_o == (onehot_o != '0));
    a_lowest : assert final ((req_i & (onehot_o - WIDTH'(1))) == '0);
  end
`endif

endmodule
