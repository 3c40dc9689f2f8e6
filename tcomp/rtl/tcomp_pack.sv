// tcomp_pack: stages O, S and P of the trace compressor. O forms the segment offsets (prefix
// sums of their lengths), S scatters the segments into one bundle, P packs the bundles
// bit-exactly into WORD_W-bit words, at most one word per cycle, and writes out the rest after
// the stop bundle.

module tcomp_pack
  import tcomp_pkg::*;
#(
    parameter  int unsigned   RECORD_W   = TC_DEF_RECORD_W,
    parameter  int unsigned   NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter  tc_field_tab_t FIELDS     = TC_DEF_FIELDS,
    parameter  int unsigned   WORD_W     = 128,
    localparam int unsigned   NumSeg     = 3 + NUM_FIELDS
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  bnd_valid_i,
    input  logic                                  bnd_end_i,
    input  logic [  NumSeg-1:0][    TC_SEG_W-1:0] bnd_val_i,
    input  logic [  NumSeg-1:0][TC_SEG_LEN_W-1:0] bnd_len_i,
    input  logic [TC_LEN_W-1:0]                   bnd_total_i,
    output logic                                  wr_o,
    output logic [  WORD_W-1:0]                   word_o,
    output logic [         8:0]                   word_bits_o,
    output logic                                  done_o,
    output logic [         8:0]                   occ_o,
    output logic                                  ovf_o
);

  localparam int unsigned BundleW = tc_bundle_max(FIELDS, NUM_FIELDS, RECORD_W);
  localparam int unsigned StageMax = tc_stage_max(FIELDS, NUM_FIELDS, RECORD_W);
  localparam int unsigned AccW = StageMax;
  localparam int unsigned WinW = StageMax + ((BundleW > WORD_W) ? BundleW : WORD_W);
  localparam int unsigned Levels = $clog2(NumSeg);

  if (StageMax >= (1 << TC_LEN_W) || BundleW >= (1 << TC_LEN_W)) begin : gen_bad_len
    $fatal(1, "tcomp_pack: the staging bound does not fit TC_LEN_W bits");
  end

  // Widest value of each segment: the run close, the marker, the head, the fields.
  function automatic int unsigned seg_max(int unsigned seg);
    if (seg == 0) begin
      return TC_RUN_LONG_LEN;
    end else if (seg == 1) begin
      return TC_MARK_LEN;
    end else if (seg == 2) begin
      return TC_SYNC_HEAD_LEN;
    end
    return tc_field_max(FIELDS, seg - 3);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Stage O: offsets, a parallel prefix (Kogge-Stone) over the segment lengths
  // -------------------------------------------------------------------------------------------
  logic [TC_LEN_W-1:0] prefix[Levels+1][NumSeg];
  logic [NumSeg-1:0][TC_LEN_W-1:0] offset;

  always_comb begin
    for (int unsigned seg = 0; seg < NumSeg; seg++) begin
      prefix[0][seg] = TC_LEN_W'(bnd_len_i[seg]);
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned seg = 0; seg < NumSeg; seg++) begin
        if (seg >= (1 << level)) begin
          prefix[level+1][seg] = prefix[level][seg] + prefix[level][seg-(1<<level)];
        end else begin
          prefix[level+1][seg] = prefix[level][seg];
        end
      end
    end
    offset[0] = '0;
    for (int unsigned seg = 1; seg < NumSeg; seg++) begin
      offset[seg] = prefix[Levels][seg-1];
    end
  end

  logic                              o_valid_q;
  logic                              o_end_q;
  logic [  NumSeg-1:0][TC_SEG_W-1:0] o_val_q;
  logic [  NumSeg-1:0][TC_LEN_W-1:0] o_off_q;
  logic [TC_LEN_W-1:0]               o_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
      o_end_q   <= 1'b0;
    end else begin
      o_valid_q <= bnd_valid_i && !clear_i;
      o_end_q   <= bnd_valid_i && bnd_end_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    o_val_q   <= bnd_val_i;
    o_off_q   <= offset;
    o_total_q <= bnd_total_i;
  end

  // -------------------------------------------------------------------------------------------
  // Stage S: every segment shifted to its offset; the segments do not overlap
  // -------------------------------------------------------------------------------------------
  logic [BundleW-1:0] placed [NumSeg];
  logic [BundleW-1:0] bundle;

  for (genvar seg = 0; seg < NumSeg; seg++) begin : gen_scatter
    localparam int unsigned SegMax = seg_max(seg);
    assign placed[seg] = BundleW'(o_val_q[seg][SegMax-1:0]) << o_off_q[seg];
  end

  always_comb begin
    bundle = '0;
    for (int unsigned seg = 0; seg < NumSeg; seg++) begin
      bundle = bundle | placed[seg];
    end
  end

  logic                s_valid_q;
  logic                s_end_q;
  logic [ BundleW-1:0] s_bundle_q;
  logic [TC_LEN_W-1:0] s_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_end_q   <= 1'b0;
    end else begin
      s_valid_q <= o_valid_q && !clear_i;
      s_end_q   <= o_end_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s_bundle_q <= bundle;
    s_total_q  <= o_total_q;
  end

  // -------------------------------------------------------------------------------------------
  // Stage P: the packer. The bits held above the occupancy are zero, so the words' padding is.
  // -------------------------------------------------------------------------------------------
  logic [    AccW-1:0] acc_q;
  logic [    AccW-1:0] acc_d;
  logic [TC_LEN_W-1:0] occ_q;
  logic [TC_LEN_W-1:0] occ_d;
  logic                drain_q;
  logic                drain_d;
  // verilator lint_off UNUSEDSIGNAL
  // The window is as wide as the staging register plus a bundle; by the bound its top bits
  // are never set when a word is written.
  logic [    WinW-1:0] window;
  // verilator lint_on UNUSEDSIGNAL
  logic [TC_LEN_W-1:0] sum;
  logic                full_word;
  logic                wr_d;
  logic [  WORD_W-1:0] word_d;
  logic [         8:0] bits_d;
  logic                done_d;
  logic                ovf_d;

  // A cycle without a bundle adds nothing (b = 0) but still writes a word held in full. The
  // shift and the length add run in parallel; the compare with WORD_W only selects.
  logic [ BundleW-1:0] p_bundle;
  logic [TC_LEN_W-1:0] p_total;

  assign p_bundle  = s_valid_q ? s_bundle_q : '0;
  assign p_total   = s_valid_q ? s_total_q : '0;
  assign window    = WinW'(acc_q) | (WinW'(p_bundle) << occ_q);
  assign sum       = occ_q + p_total;
  assign full_word = sum >= TC_LEN_W'(WORD_W);

  always_comb begin
    acc_d   = acc_q;
    occ_d   = occ_q;
    drain_d = drain_q;
    wr_d    = 1'b0;
    word_d  = window[WORD_W-1:0];
    bits_d  = 9'(WORD_W);
    done_d  = 1'b0;
    ovf_d   = 1'b0;
    if (s_valid_q || !drain_q) begin
      if (full_word) begin
        wr_d  = 1'b1;
        acc_d = window[WORD_W+:AccW];
        occ_d = sum - TC_LEN_W'(WORD_W);
        ovf_d = 32'(sum) - WORD_W > StageMax;
        if (s_valid_q && s_end_q) begin
          if (sum == TC_LEN_W'(WORD_W)) begin
            done_d = 1'b1;
          end else begin
            drain_d = 1'b1;
          end
        end
      end else begin
        acc_d = window[AccW-1:0];
        occ_d = sum;
        if (s_valid_q && s_end_q) begin
          // The stop: the last, partial word goes out now, padded with zeros.
          if (sum != '0) begin
            wr_d   = 1'b1;
            bits_d = sum;
          end
          acc_d  = '0;
          occ_d  = '0;
          done_d = 1'b1;
        end
      end
    end else begin
      // Draining after the stop bundle: what is held goes out, the last word padded.
      wr_d   = 1'b1;
      word_d = acc_q[WORD_W-1:0];
      if (occ_q > TC_LEN_W'(WORD_W)) begin
        acc_d = acc_q >> WORD_W;
        occ_d = occ_q - TC_LEN_W'(WORD_W);
      end else begin
        bits_d  = occ_q;
        acc_d   = '0;
        occ_d   = '0;
        drain_d = 1'b0;
        done_d  = 1'b1;
      end
    end
  end

  // The staging register is reset: its bits above the occupancy must be zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      occ_q   <= '0;
      drain_q <= 1'b0;
      wr_o    <= 1'b0;
      done_o  <= 1'b0;
      ovf_o   <= 1'b0;
    end else if (clear_i) begin
      acc_q   <= '0;
      occ_q   <= '0;
      drain_q <= 1'b0;
      wr_o    <= 1'b0;
      done_o  <= 1'b0;
      ovf_o   <= 1'b0;
    end else begin
      acc_q   <= acc_d;
      occ_q   <= occ_d;
      drain_q <= drain_d;
      wr_o    <= wr_d;
      done_o  <= done_d;
      ovf_o   <= ovf_d;
    end
  end

  always_ff @(posedge clk_i) begin
    word_o      <= word_d;
    word_bits_o <= bits_d;
  end

  assign occ_o = occ_q;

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

  // The bound of the specification: the packer never holds more than StageMax bits.
  a_occupancy_bound :
  assert property (32'(occ_q) <= StageMax);
  a_no_overflow :
  assert property (!ovf_o);
  // Bits held above the occupancy are zero (the padding of the last word).
  a_acc_clean :
  assert property ((acc_q >> occ_q) == '0);
  // Bundle values carry nothing above their lengths.
  a_bundle_clean :
  assert property (s_valid_q |-> (s_bundle_q >> s_total_q) == '0);
  // A full word is written in any cycle, with or without a bundle.
  a_write_when_full :
  assert property (!drain_q && 32'(sum) >= WORD_W |-> wr_d);
  a_bundle_fits :
  assert property (bnd_valid_i |-> 32'(bnd_total_i) <= BundleW);
  // No bundle follows the stop bundle until a clear; the drain is alone.
  a_no_bundle_in_drain :
  assert property (drain_q |-> !s_valid_q);
  a_end_then_quiet :
  assert property (bnd_valid_i && bnd_end_i && !clear_i |=> !bnd_valid_i || clear_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
