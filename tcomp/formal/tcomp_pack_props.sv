// tcomp_pack_props: the packer's bound properties as concurrent assertions, bound into
// tcomp_pack in every Verilator bench that includes it. The formal harness proves the same
// properties as immediate assertions (tcomp_pack_ftop).

// Some ports of the unit serve only the binding.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module tcomp_pack_props
  import tcomp_pkg::*;
#(
    parameter int unsigned   RECORD_W   = TC_DEF_RECORD_W,
    parameter int unsigned   NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter tc_field_tab_t FIELDS     = TC_DEF_FIELDS,
    parameter int unsigned   WORD_W     = 128
) (
    input logic                clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic                clear_i,
    input logic                bnd_valid_i,
    input logic                bnd_end_i,
    input logic [TC_LEN_W-1:0] bnd_total_i,
    input logic                wr_o,
    input logic [  WORD_W-1:0] word_o,
    input logic [         8:0] word_bits_o,
    input logic                done_o,
    input logic [         8:0] occ_o,
    input logic                ovf_o
);

  localparam int unsigned StageMax = tc_stage_max(FIELDS, NUM_FIELDS, RECORD_W);
  localparam int unsigned Excess = StageMax + 1 - WORD_W;

  logic [TC_LEN_W-1:0] p_total;
  logic [9:0] bucket;

  tcomp_pack_ref #(
      .WORD_W(WORD_W),
      .LEN_W (TC_LEN_W)
  ) u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .bnd_valid_i(bnd_valid_i),
      .bnd_total_i(bnd_total_i),
      .p_total_o  (p_total),
      .bucket_o   (bucket)
  );

  // The bits held after a cycle: those before it, plus the bundle it took in, less the word
  // it wrote (word_o, word_bits_o and occ_o are the P cycle's flops, one cycle later).
  logic [9:0] occ_q;
  logic [TC_LEN_W-1:0] p_total_q;
  logic clear_q;
  logic [10:0] occ_expect;

  always_ff @(posedge clk_i) begin
    occ_q     <= 10'(occ_o);
    p_total_q <= p_total;
    clear_q   <= clear_i;
  end

  assign occ_expect = 11'(occ_q) + 11'(p_total_q) - (wr_o ? 11'(word_bits_o) : 11'd0);

  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The contract the packer relies on: the bundles keep the window bound.
  a_pack_input_bound :
  assert property (32'(bucket) <= Excess);
  // The staging register never holds more than STAGE_MAX bits, so it never overflows.
  a_pack_occ_bound :
  assert property (32'(occ_o) <= StageMax);
  a_pack_no_ovf :
  assert property (!ovf_o);
  // One word per cycle keeps up: a P cycle that writes no word holds less than a word.
  a_pack_write_when_full :
  assert property (##1 !wr_o |-> 32'(occ_o) < WORD_W);
  // No bit lost or made: the bits held follow the bits taken in and written out.
  a_pack_conserve :
  assert property (##1 !clear_q |-> 11'(occ_o) == occ_expect);
  // A word carries at most WORD_W bits, and fewer only as the stop's last word (the latter,
  // and the zero bits past the end, are checked in simulation only: the proof is about
  // bit counts).
  a_pack_word_bits :
  assert property (wr_o |-> word_bits_o != '0 && 32'(word_bits_o) <= WORD_W);
  a_pack_partial_last :
  assert property (wr_o && 32'(word_bits_o) < WORD_W |-> done_o);
  // Bits past the stream's end are zero.
  a_pack_zero_above :
  assert property (wr_o |-> (word_o >> word_bits_o) == '0);

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
