// axi4_addr_chk: address rules of one AXI4 address channel (AW or AR), stage E, evaluated at
// the handshake: burst type, WRAP length and alignment, FIXED length, 4 KB boundary, size
// against the bus, exclusive-access restrictions and reserved cache encodings.

module axi4_addr_chk
  import axi4_pkg::*;
#(
    parameter int unsigned ADDR_W   = AX_ADDR_W,
    parameter int unsigned BUS_SIZE = 3
) (
    input  logic                   clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   hs_i,
    // Only the offset in the 4 KB page matters to the rules.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [     ADDR_W-1:0] addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   AX_LEN_W-1:0] len_i,
    input  logic [            2:0] size_i,
    input  logic [            1:0] burst_i,
    input  logic                   lock_i,
    // Bufferable (bit 0) takes part in no reserved encoding.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [            3:0] cache_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [AX_AD_RULES-1:0] fault_o,
    output logic                   lanes_ok_o
);

  if (ADDR_W < 12) begin : gen_bad_addr_w
    $fatal(1, "axi4_addr_chk: ADDR_W must be at least 12");
  end
  if (BUS_SIZE < 2 || BUS_SIZE > 7) begin : gen_bad_bus_size
    $fatal(1, "axi4_addr_chk: BUS_SIZE must be 2 to 7");
  end

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned ExclMaxBytes = 128;
  localparam logic [AX_LEN_W-1:0] MaxLen16 = AX_LEN_W'(15);

  logic [     AX_LEN_W:0] beats;  // BL = len + 1
  logic [           15:0] size_mask;
  logic [           15:0] total;  // NB x BL bytes
  logic [           16:0] page_end;  // first byte after the burst, from the page start
  logic                   beats_pow2;
  logic                   wrap_len_ok;
  logic [AX_AD_RULES-1:0] rule;

  assign beats = {1'b0, len_i} + (AX_LEN_W + 1)'(1);
  assign size_mask = 16'((1 << size_i) - 1);
  assign total = 16'(beats) << size_i;
  assign page_end = {5'd0, addr_i[11:0] & ~size_mask[11:0]} + {1'b0, total};
  assign beats_pow2 = (beats & (beats - (AX_LEN_W + 1)'(1))) == '0;
  assign wrap_len_ok = (len_i == AX_LEN_W'(1)) || (len_i == AX_LEN_W'(3)) ||
      (len_i == AX_LEN_W'(7)) || (len_i == AX_LEN_W'(15));

  always_comb begin
    rule = '0;
    rule[AX_AD_BURST_RSVD] = burst_i == AX_BURST_RSVD;
    rule[AX_AD_WRAP_LEN] = (burst_i == AX_BURST_WRAP) && !wrap_len_ok;
    rule[AX_AD_WRAP_ALIGN] = (burst_i == AX_BURST_WRAP) && ((16'(addr_i[6:0]) & size_mask) != '0);
    rule[AX_AD_FIXED_LEN] = (burst_i == AX_BURST_FIXED) && (len_i > MaxLen16);
    rule[AX_AD_CROSS_4K] = (burst_i == AX_BURST_INCR) && (page_end > 17'(PageBytes));
    rule[AX_AD_SIZE_WIDE] = 32'(size_i) > BUS_SIZE;
    rule[AX_AD_EXCL_LEN] = lock_i && (len_i > MaxLen16);
    rule[AX_AD_EXCL_BYTES] = lock_i && (!beats_pow2 || (total > 16'(ExclMaxBytes)));
    rule[AX_AD_EXCL_ALIGN] = lock_i && beats_pow2 && (total <= 16'(ExclMaxBytes)) &&
        ((16'(addr_i[6:0]) & (total - 16'd1)) != '0);
    rule[AX_AD_CACHE_RSVD] = !cache_i[1] && (cache_i[3:2] != 2'b00);
  end

  assign fault_o = hs_i ? rule : '0;
  // Lanes are defined only for a known burst type, a legal WRAP and a size within the bus.
  assign lanes_ok_o = !rule[AX_AD_BURST_RSVD] && !rule[AX_AD_WRAP_LEN] &&
      !rule[AX_AD_WRAP_ALIGN] && !rule[AX_AD_SIZE_WIDE];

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

  // Rules are reported only at a handshake; a WRAP burst never crosses its page.
  a_fault_needs_hs :
  assert property (fault_o != '0 |-> hs_i);
  a_wrap_in_page :
  assert property (hs_i && burst_i == AX_BURST_WRAP && lanes_ok_o |-> !rule[AX_AD_CROSS_4K]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
