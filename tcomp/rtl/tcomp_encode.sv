// tcomp_encode: stage E of the trace compressor. Decides each captured cycle's tokens (run
// close, trigger marker, record or sync token), keeps the open run and the stream position,
// places the sync tokens, and hands the cycle's bundle of segments to the packer.

module tcomp_encode
  import tcomp_pkg::*;
#(
    parameter  int unsigned   RECORD_W   = TC_DEF_RECORD_W,
    parameter  int unsigned   NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter  tc_field_tab_t FIELDS     = TC_DEF_FIELDS,
    parameter  int unsigned   WORD_W     = 128,
    parameter  int unsigned   PW         = 19,
    localparam int unsigned   NumSeg     = 3 + NUM_FIELDS
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    cap_i,
    input  logic                                    stop_i,
    input  logic                                    trig_i,
    // verilator lint_off UNUSEDSIGNAL
    // COMMIT keeps sync_words at or below RING_WORDS / 2, so the bits that would shift past
    // the stream position's width are zero (small rings at 256-bit words).
    input  logic [          15:0]                   sync_words_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    l_valid_i,
    input  logic                                    l_same_i,
    input  logic [ TC_TIME_W-1:0]                   l_time_i,
    input  logic [  RECORD_W-1:0]                   l_full_i,
    input  logic [NUM_FIELDS-1:0]                   l_changed_i,
    input  logic [NUM_FIELDS-1:0][    TC_SEG_W-1:0] l_code_i,
    input  logic [NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] l_len_i,
    input  logic [  TC_LEN_W-1:0]                   l_rec_len_i,
    output logic                                    sync_o,
    output logic [        PW-1:0]                   pos_o,
    output logic                                    bnd_valid_o,
    output logic                                    bnd_end_o,
    output logic [    NumSeg-1:0][    TC_SEG_W-1:0] bnd_val_o,
    output logic [    NumSeg-1:0][TC_SEG_LEN_W-1:0] bnd_len_o,
    output logic [  TC_LEN_W-1:0]                   bnd_total_o,
    output logic                                    bnd_sync_o,
    output logic                                    bnd_trig_o,
    output logic [        PW-1:0]                   bnd_tok_pos_o
);

  localparam int unsigned SyncLen = tc_sync_len(RECORD_W);
  localparam int unsigned LgWord = $clog2(WORD_W);
  localparam int unsigned SegRun = 0;
  localparam int unsigned SegMark = 1;
  localparam int unsigned SegHead = 2;
  localparam int unsigned SegField0 = 3;
  localparam logic [TC_RUN_CNT_W-1:0] RunShortLast = TC_RUN_CNT_W'(TC_RUN_SHORT_MAX - 1);
  localparam logic [TC_RUN_CNT_W-1:0] RunFullBefore = TC_RUN_CNT_W'(TC_RUN_MAX - 2);

  if (SyncLen + TC_RUN_LONG_LEN >= (1 << TC_LEN_W)) begin : gen_bad_len
    $fatal(1, "tcomp_encode: the bundle length does not fit TC_LEN_W bits");
  end
  if ((1 << LgWord) != WORD_W) begin : gen_bad_word
    $fatal(1, "tcomp_encode: WORD_W must be a power of two");
  end

  // -------------------------------------------------------------------------------------------
  // State: stream position, sync placement, the open run
  // -------------------------------------------------------------------------------------------
  logic                    first_q;  // the next captured cycle is the first after ARM
  logic                    due_q;  // SYNC_WORDS words since the last sync bundle started
  logic [          PW-1:0] pos_q;
  logic [          PW-1:0] next_sync_q;  // P_s + SYNC_WORDS * WORD_W
  logic                    run_open_q;
  logic                    run_kind_q;  // 0 repeat run, 1 empty run
  logic [TC_RUN_CNT_W-1:0] run_cnt_q;  // cycles in the open run minus one
  logic                    run_long_q;  // the open run needs the long form
  logic                    run_full_q;  // the open run has TC_RUN_MAX cycles

  logic                    sync_now;
  logic                    is_rec;
  logic                    run_cycle;
  logic                    cycle_kind;
  logic                    run_cont;
  logic                    run_close;
  logic                    mark;
  logic                    bundle;
  logic                    due_d;
  logic [          PW-1:0] since_sync;

  assign sync_now = cap_i && (first_q || due_q);
  assign is_rec = cap_i && !sync_now && l_valid_i && !l_same_i;
  assign run_cycle = cap_i && !sync_now && !is_rec;
  assign cycle_kind = !l_valid_i;
  // A trigger cycle always starts a new run, after its marker.
  assign run_cont = run_cycle && run_open_q && (cycle_kind == run_kind_q) && !trig_i && !run_full_q;
  assign run_close = run_open_q && (stop_i || (cap_i && !run_cont));
  assign mark = cap_i && trig_i && !sync_now;
  assign bundle = cap_i || stop_i;
  assign sync_o = sync_now;

  // Sync placement, registered: the position of this cycle's bundle against the threshold
  // set by the last sync bundle; a sync cycle itself never makes the next one due.
  assign since_sync = pos_q - next_sync_q;
  assign due_d = !sync_now && !since_sync[PW-1];

  // -------------------------------------------------------------------------------------------
  // The bundle
  // -------------------------------------------------------------------------------------------
  logic [         NumSeg-1:0][    TC_SEG_W-1:0] seg_val;
  logic [         NumSeg-1:0][TC_SEG_LEN_W-1:0] seg_len;
  logic [      SegField0-1:0][    TC_SEG_W-1:0] tok_val;  // run close, marker, head
  logic [      SegField0-1:0][TC_SEG_LEN_W-1:0] tok_len;
  logic [     NUM_FIELDS-1:0][    TC_SEG_W-1:0] fld_val;
  logic [     NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] fld_len;
  logic [       TC_LEN_W-1:0]                   close_len;
  logic [       TC_LEN_W-1:0]                   mark_len;
  logic [       TC_LEN_W-1:0]                   token_len;
  logic [       TC_LEN_W-1:0]                   total;
  logic [TC_RUN_LONG_LEN-1:0]                   run_token;

  assign run_token = {run_cnt_q, run_long_q, run_kind_q, TC_PFX_RUN};
  assign close_len = run_close ? (run_long_q ? TC_LEN_W'(TC_RUN_LONG_LEN) :
                                               TC_LEN_W'(TC_RUN_SHORT_LEN)) : '0;
  assign mark_len = mark ? TC_LEN_W'(TC_MARK_LEN) : '0;
  assign token_len = sync_now ? TC_LEN_W'(SyncLen) : (is_rec ? l_rec_len_i : '0);
  assign total = close_len + mark_len + token_len;

  always_comb begin
    tok_val = '0;
    tok_len = '0;
    if (run_close) begin
      // A short run's count is below 8, so the bits above the short form are zero.
      tok_val[SegRun] = TC_SEG_W'(run_token);
      tok_len[SegRun] = TC_SEG_LEN_W'(close_len);
    end
    if (mark) begin
      tok_val[SegMark] = TC_SEG_W'(TC_PFX_MARK);
      tok_len[SegMark] = TC_SEG_LEN_W'(TC_MARK_LEN);
    end
    if (sync_now) begin
      tok_val[SegHead] = {l_time_i, trig_i, l_valid_i, TC_PFX_SYNC};
      tok_len[SegHead] = TC_SEG_LEN_W'(TC_SYNC_HEAD_LEN);
    end else if (is_rec) begin
      tok_val[SegHead] = TC_SEG_W'({l_changed_i, TC_PFX_RECORD});
      tok_len[SegHead] = TC_SEG_LEN_W'(1 + NUM_FIELDS);
    end
  end

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : gen_field_seg
    localparam int unsigned Off = tc_field_off(FIELDS, f);
    localparam int unsigned Width = int'(FIELDS[f].width);

    // A sync token carries every field as a literal without a flag.
    always_comb begin
      if (sync_now) begin
        fld_val[f] = TC_SEG_W'(l_full_i[Off+:Width]);
        fld_len[f] = TC_SEG_LEN_W'(Width);
      end else if (is_rec) begin
        fld_val[f] = l_code_i[f];
        fld_len[f] = l_len_i[f];
      end else begin
        fld_val[f] = '0;
        fld_len[f] = '0;
      end
    end
  end

  assign seg_val = {fld_val, tok_val};
  assign seg_len = {fld_len, tok_len};

  // -------------------------------------------------------------------------------------------
  // State update
  // -------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= 1'b1;
      due_q       <= 1'b0;
      pos_q       <= '0;
      next_sync_q <= '0;
      run_open_q  <= 1'b0;
      run_kind_q  <= 1'b0;
      run_cnt_q   <= '0;
      run_long_q  <= 1'b0;
      run_full_q  <= 1'b0;
      bnd_valid_o <= 1'b0;
      bnd_end_o   <= 1'b0;
    end else if (clear_i) begin
      first_q     <= 1'b1;
      due_q       <= 1'b0;
      pos_q       <= '0;
      run_open_q  <= 1'b0;
      run_long_q  <= 1'b0;
      run_full_q  <= 1'b0;
      bnd_valid_o <= 1'b0;
      bnd_end_o   <= 1'b0;
    end else begin
      bnd_valid_o <= bundle;
      bnd_end_o   <= stop_i;
      if (bundle) begin
        pos_q <= pos_q + PW'(total);
      end
      if (cap_i) begin
        first_q <= 1'b0;
        due_q   <= due_d;
      end
      if (sync_now) begin
        next_sync_q <= pos_q + (PW'(sync_words_i) << LgWord);
      end
      if (stop_i) begin
        run_open_q <= 1'b0;
      end else if (cap_i) begin
        if (run_cont) begin
          run_cnt_q  <= run_cnt_q + 1'b1;
          run_long_q <= run_long_q || (run_cnt_q == RunShortLast);
          run_full_q <= run_cnt_q == RunFullBefore;
        end else if (run_cycle) begin
          run_open_q <= 1'b1;
          run_kind_q <= cycle_kind;
          run_cnt_q  <= '0;
          run_long_q <= 1'b0;
          run_full_q <= 1'b0;
        end else begin
          run_open_q <= 1'b0;
        end
      end
    end
  end

  // The bundle registers are data: bnd_valid_o qualifies them.
  always_ff @(posedge clk_i) begin
    bnd_val_o     <= seg_val;
    bnd_len_o     <= seg_len;
    bnd_total_o   <= total;
    bnd_sync_o    <= sync_now;
    bnd_trig_o    <= cap_i && trig_i;
    bnd_tok_pos_o <= pos_q + PW'(close_len);
  end

  assign pos_o = pos_q;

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
  default disable iff (!rst_ni || !rst_seen); a_cap_not_stop :
  assert property (!(cap_i && stop_i));
  a_controls_known :
  assert property (!$isunknown({clear_i, cap_i, stop_i}));
  // One cycle token at most; the bundle fits its bound.
  a_one_token :
  assert property ($onehot0({sync_now, is_rec, run_cycle}));
  a_total_bound :
  assert property (32'(total) <= tc_bundle_max(FIELDS, NUM_FIELDS, RECORD_W));
  a_total_sum :
  assert property (bnd_valid_o |-> 32'(bnd_total_o) == sum_lengths(bnd_len_o));
  // A run never exceeds TC_RUN_MAX cycles and the long flag matches the count.
  a_run_long :
  assert property (run_open_q |-> run_long_q == (32'(run_cnt_q) >= TC_RUN_SHORT_MAX));
  a_run_full :
  assert property (run_open_q |-> run_full_q == (32'(run_cnt_q) == TC_RUN_MAX - 1));
  // The first captured cycle after ARM is a sync cycle.
  a_first_sync :
  assert property (cap_i && first_q |-> sync_now);
  // A stop leaves no run open.
  a_stop_closes :
  assert property (stop_i && !clear_i |=> !run_open_q);

  function automatic int unsigned sum_lengths(logic [NumSeg-1:0][TC_SEG_LEN_W-1:0] lens);
    int unsigned sum;
    sum = 0;
    for (int unsigned seg = 0; seg < NumSeg; seg++) begin
      sum += int'(lens[seg]);
    end
    return sum;
  endfunction
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
