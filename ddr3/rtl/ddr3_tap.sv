// ddr3_tap: registers every DFI command slot, dfi_reset_n and trig_i with no logic in front of
// the flops (stage T). Control bits are reset to a deselect with CKE low; bank and address are
// not reset, they mean nothing while every chip select is high.

module ddr3_tap
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter type         slot_t = ddr3_pkg::ddr3_slot_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  slot_t [PHASES-1:0] dfi_slot_i,
    input  logic               dfi_reset_n_i,
    input  logic               trig_i,
    output slot_t [PHASES-1:0] slot_o,
    output logic               dfi_reset_n_o,
    output logic               trig_o
);

  localparam int unsigned Ranks = $bits(dfi_slot_i[0].cke);
  localparam int unsigned RowW = $bits(dfi_slot_i[0].address);
  localparam int unsigned BankW = $bits(dfi_slot_i[0].bank);

  if ((PHASES != 1) && (PHASES != 2) && (PHASES != 4)) begin : gen_bad_phases
    $fatal(1, "ddr3_tap: PHASES must be 1, 2 or 4");
  end
  if ($bits(dfi_slot_i[0].cs_n) != Ranks) begin : gen_bad_cs_w
    $fatal(1, "ddr3_tap: slot_t.cs_n and slot_t.cke must have one bit per rank");
  end

  logic [PHASES-1:0][Ranks-1:0] cke_q;
  logic [PHASES-1:0][Ranks-1:0] cs_n_q;
  logic [PHASES-1:0]            ras_n_q;
  logic [PHASES-1:0]            cas_n_q;
  logic [PHASES-1:0]            we_n_q;
  logic [PHASES-1:0][BankW-1:0] bank_q;
  logic [PHASES-1:0][ RowW-1:0] address_q;
  logic                         reset_n_q;
  logic                         trig_q;

  // A reset of the checker alone is no DRAM reset: dfi_reset_n resets high, so the bank state of
  // a running controller is not forced to idle by it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cke_q     <= '0;
      cs_n_q    <= '1;
      ras_n_q   <= '1;
      cas_n_q   <= '1;
      we_n_q    <= '1;
      reset_n_q <= 1'b1;
      trig_q    <= 1'b0;
    end else begin
      for (int slot = 0; slot < PHASES; slot++) begin
        cke_q[slot]   <= dfi_slot_i[slot].cke;
        cs_n_q[slot]  <= dfi_slot_i[slot].cs_n;
        ras_n_q[slot] <= dfi_slot_i[slot].ras_n;
        cas_n_q[slot] <= dfi_slot_i[slot].cas_n;
        we_n_q[slot]  <= dfi_slot_i[slot].we_n;
      end
      reset_n_q <= dfi_reset_n_i;
      trig_q    <= trig_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < PHASES; slot++) begin
      bank_q[slot]    <= dfi_slot_i[slot].bank;
      address_q[slot] <= dfi_slot_i[slot].address;
    end
  end

  always_comb begin
    for (int slot = 0; slot < PHASES; slot++) begin
      slot_o[slot]         = '0;
      slot_o[slot].cke     = cke_q[slot];
      slot_o[slot].cs_n    = cs_n_q[slot];
      slot_o[slot].ras_n   = ras_n_q[slot];
      slot_o[slot].cas_n   = cas_n_q[slot];
      slot_o[slot].we_n    = we_n_q[slot];
      slot_o[slot].bank    = bank_q[slot];
      slot_o[slot].address = address_q[slot];
    end
  end

  assign dfi_reset_n_o = reset_n_q;
  assign trig_o        = trig_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // Every tap flop follows its pin one cycle late, with nothing in front of it.
  a_slots_follow_pins :
  assert property (1'b1 |=> slot_o == $past(dfi_slot_i));
  a_reset_follows_pin :
  assert property (1'b1 |=> dfi_reset_n_o == $past(dfi_reset_n_i));
  a_trig_follows_pin :
  assert property (1'b1 |=> trig_o == $past(trig_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
