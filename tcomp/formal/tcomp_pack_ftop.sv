// tcomp_pack_ftop: formal harness of tcomp_pack at the default field table. Any bundle
// sequence whose windows meet the specification's bound; the packer's properties as
// immediate assertions (the same as the concurrent ones of tcomp_pack_props).

module tcomp_pack_ftop
  import tcomp_pkg::*;
#(
    localparam int unsigned NumSeg = 3 + TC_DEF_NUM_FIELDS
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  clear_i,
    input logic                                  bnd_valid_i,
    input logic                                  bnd_end_i,
    input logic [  NumSeg-1:0][TC_SEG_LEN_W-1:0] bnd_len_i,
    input logic [TC_LEN_W-1:0]                   bnd_total_i
);

  localparam int unsigned WordW = 128;
  localparam int unsigned StageMax = tc_stage_max(
      TC_DEF_FIELDS, TC_DEF_NUM_FIELDS, TC_DEF_RECORD_W
  );
  localparam int unsigned Excess = StageMax + 1 - WordW;

  // The proof is about bit counts; the bench checks the bits themselves, so the segment
  // values are zero here and stay out of the cone of the properties.
  logic [NumSeg-1:0][TC_SEG_W-1:0] bnd_val;
  assign bnd_val = '0;

  logic             wr;
  // The word's bits and done_o are the benches' to check; the proof counts bits.
  // verilator lint_off UNUSEDSIGNAL
  logic [WordW-1:0] word;
  logic             done;
  // verilator lint_on UNUSEDSIGNAL
  logic [      8:0] word_bits;
  logic [      8:0] occ;
  logic             ovf;

  tcomp_pack #(
      .WORD_W(WordW)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .bnd_valid_i(bnd_valid_i),
      .bnd_end_i  (bnd_end_i),
      .bnd_val_i  (bnd_val),
      .bnd_len_i  (bnd_len_i),
      .bnd_total_i(bnd_total_i),
      .wr_o       (wr),
      .word_o     (word),
      .word_bits_o(word_bits),
      .done_o     (done),
      .occ_o      (occ),
      .ovf_o      (ovf)
  );

  // Bundle totals on their way to P, as the bind module keeps them.
  logic [TC_LEN_W-1:0] p_total;
  logic [9:0] ref_bucket;

  tcomp_pack_ref #(
      .WORD_W(WordW),
      .LEN_W (TC_LEN_W)
  ) u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .bnd_valid_i(bnd_valid_i),
      .bnd_total_i(bnd_total_i),
      .p_total_o  (p_total),
      .bucket_o   (ref_bucket)
  );

  // ---------------------------------------------------------------------------------------
  // The input contract
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned seg_max(int unsigned seg);
    if (seg == 0) return TC_RUN_LONG_LEN;
    if (seg == 1) return TC_MARK_LEN;
    if (seg == 2) return TC_SYNC_HEAD_LEN;
    return tc_field_max(TC_DEF_FIELDS, seg - 3);
  endfunction

  logic [10:0] len_sum;
  logic        lens_ok;
  always_comb begin
    len_sum = '0;
    lens_ok = 1'b1;
    for (int unsigned seg = 0; seg < NumSeg; seg++) begin
      len_sum = len_sum + 11'(bnd_len_i[seg]);
      if (32'(bnd_len_i[seg]) > seg_max(seg)) lens_ok = 1'b0;
      if (bnd_end_i && seg != 0 && bnd_len_i[seg] != '0) lens_ok = 1'b0;
    end
  end

  // The window bound at the input: the leaky bucket of the bits given less WORD_W per cycle
  // never exceeds EXCESS. A clear empties it; a bundle given in the clear's cycle is dropped.
  logic [9:0] bucket_q;
  logic [10:0] bucket_sum;
  logic [9:0] bucket_d;
  logic ended_q;

  assign bucket_sum = 11'(bucket_q) + ((bnd_valid_i && !clear_i) ? 11'(bnd_total_i) : 11'd0);
  assign bucket_d   = (bucket_sum > 11'(WordW)) ? 10'(bucket_sum - 11'(WordW)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q <= '0;
      ended_q  <= 1'b0;
    end else if (clear_i) begin
      bucket_q <= '0;
      ended_q  <= 1'b0;
    end else begin
      bucket_q <= bucket_d;
      if (bnd_valid_i && bnd_end_i) ended_q <= 1'b1;
    end
  end

  // History for the conservation property.
  logic                past_valid_q;
  logic                clear_q;
  logic [         9:0] occ_q;
  logic [TC_LEN_W-1:0] p_total_q;
  logic [        10:0] occ_expect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    clear_q   <= clear_i;
    occ_q     <= 10'(occ);
    p_total_q <= p_total;
  end

  assign occ_expect = 11'(occ_q) + 11'(p_total_q) - (wr ? 11'(word_bits) : 11'd0);

  // The first cycle of every trace is in reset (formal only: an initial value).
  // verilator lint_off PROCASSINIT
  logic f_started = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk_i) f_started <= 1'b1;

  always_comb begin
    if (!f_started) assume (!rst_ni);
    if (rst_ni) begin
      if (bnd_valid_i) begin
        assume (lens_ok);
        assume (len_sum == 11'(bnd_total_i));
        assume (!ended_q || clear_i);
      end
      assume (32'(bucket_d) <= Excess);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties (concurrent forms in tcomp_pack_props)
  // ---------------------------------------------------------------------------------------
  // Strengthening invariants for the k-induction (true in every reachable state): the bucket at P is the one
  // at the input two cycles earlier, and bounds the bits held.
  logic [10:0] ref_mid;
  logic [ 9:0] ref_mid_b;
  logic [10:0] ref_in;
  logic [ 9:0] ref_in_b;
  assign ref_mid = 11'(ref_bucket) + 11'(p_total);
  assign ref_mid_b = (ref_mid > 11'(WordW)) ? 10'(ref_mid - 11'(WordW)) : '0;
  assign ref_in = 11'(ref_mid_b) + 11'(u_ref.o_total_q);
  assign ref_in_b = (ref_in > 11'(WordW)) ? 10'(ref_in - 11'(WordW)) : '0;

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (ref_in_b == bucket_q);
      assert (32'(ref_bucket) <= Excess);
      assert (32'(occ) + 1 <= 32'(ref_bucket) + WordW);
    end
    // The unit's pipeline holds the totals the reference holds, and it drains only after
    // the stop with bits held.
    if (rst_ni) begin
      assert (u_pack.occ_q == TC_LEN_W'(occ));
      assert (!u_pack.drain_q || (ended_q && u_pack.occ_q != '0));
      assert ((u_pack.s_valid_q ? u_pack.s_total_q : '0) == p_total);
      assert ((u_pack.o_valid_q ? u_pack.o_total_q : '0) == u_ref.o_total_q);
      assert (!u_pack.s_valid_q || !u_pack.s_end_q || ended_q);
      assert (!u_pack.o_valid_q || !u_pack.o_end_q || ended_q);
      assert (!(u_pack.s_valid_q && u_pack.s_end_q) || !u_pack.o_valid_q);
      assert (!u_pack.drain_q || (!u_pack.s_valid_q && !u_pack.o_valid_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(occ) <= StageMax);  // a_pack_occ_bound
      assert (!ovf);  // a_pack_no_ovf
      assert (!wr || (word_bits != '0 && 32'(word_bits) <= WordW));  // a_pack_word_bits
    end
    if (rst_ni && past_valid_q) begin
      assert (wr || 32'(occ) < WordW);  // a_pack_write_when_full
      assert (clear_q || 11'(occ) == occ_expect);  // a_pack_conserve
    end
  end

endmodule
