// xtrig_ext_in: one external trigger input: synchronized into clk_i, filtered so that a new
// level must hold for EXT_FILTER + 1 cycles, and turned into a one-cycle event on the enabled
// edges of the filtered level.

module xtrig_ext_in (
    input  logic       clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       ext_i,
    input  logic [7:0] filter_i,
    input  logic       rise_en_i,
    input  logic       fall_en_i,
    output logic       evt_o
);

  logic       level_sync;
  logic       level_q;
  logic [7:0] stable_q;
  logic       differ;
  logic       flip;
  logic       evt_q;

  cmn_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ext_i),
      .q_o   (level_sync)
  );

  // The count of cycles the new level has held never passes the filter: it flips there.
  assign differ = level_sync != level_q;
  assign flip   = differ && (stable_q >= filter_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= 1'b0;
      stable_q <= '0;
      evt_q    <= 1'b0;
    end else begin
      if (flip) begin
        level_q  <= level_sync;
        stable_q <= '0;
      end else if (differ) begin
        stable_q <= stable_q + 8'd1;
      end else begin
        stable_q <= '0;
      end
      evt_q <= flip && (level_sync ? rise_en_i : fall_en_i);
    end
  end

  assign evt_o = evt_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The filtered level changes only at a flip; an event only from a flip.
  a_level_at_flip :
  assert property (!flip |=> $stable(level_q));
  a_event_at_flip :
  assert property (evt_o |-> $past(flip));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
