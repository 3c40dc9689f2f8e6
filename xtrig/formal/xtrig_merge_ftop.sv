// xtrig_merge_ftop: proof harness of the merge of an in crossing at the matrix's widths: the
// events and the crossing's ready are free (so every behaviour of the crossing is covered);
// the proof starts in reset, and later resets are free.

module xtrig_merge_ftop
  import xtrig_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [XT_KINDS-1:0] evt_i,
    input logic                ready_i
);

  logic                  launch;
  logic [  XT_KINDS-1:0] kinds;
  logic [XT_MERGE_W-1:0] count;
  logic [  XT_KINDS-1:0] pend;

  xtrig_evt_merge #(
      .KINDS  (XT_KINDS),
      .COUNT_W(XT_MERGE_W)
  ) u_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .evt_i   (evt_i),
      .ready_i (ready_i),
      .launch_o(launch),
      .kinds_o (kinds),
      .count_o (count),
      .pend_o  (pend)
  );

  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) assume (!rst_ni);
  end

  // Reachability: a transfer with both kinds and a merged count; a saturated count.
  always_comb begin
    cover (launch && kinds == 2'b11 && count != '0);
    cover (count == XT_MERGE_MAX);
  end

endmodule

// The merge's properties (the benches bind them through xtrig_binds.sv).
bind xtrig_evt_merge xtrig_merge_props #(
    .KINDS  (KINDS),
    .COUNT_W(COUNT_W)
) u_merge_props (.*);
