// snap_deser: the controller's chain input. Tail beat and returned token land in flops; the
// token frames each beat. Dump beats are packed into payload words and every header word is
// checked at its expected place; select-pass beats give the readback, test beats the length.

module snap_deser
  import snap_pkg::*;
#(
    parameter int unsigned  SEGMENTS   = SNAP_SEGMENTS,
    parameter int unsigned  CHAIN_W    = SNAP_CHAIN_W,
    parameter snap_w_tab_t  SEG_W_TAB  = snap_uniform_w(SNAP_SEGW_W'(SNAP_SEG_W)),
    parameter snap_id_tab_t SEG_ID_TAB = snap_default_ids()
) (
    input  logic                            clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    // The returned token frames the beats by its mode and shift bit; its capture fields and
    // lanes are spent by then. Of the geometry the deserializer uses the words and lanes.
    // verilator lint_off UNUSEDSIGNAL
    input  snap_ctl_t                       chain_ctl_i,
    input  logic       [       CHAIN_W-1:0] chain_tail_i,
    input  snap_geom_t                      geom_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [              31:0] mask_i,
    input  logic                            dump_start_i,
    input  logic                            abandon_i,
    input  logic                            select_start_i,
    input  logic                            test_start_i,
    // Dump: one payload word per word_v_o cycle
    output logic                            payload_done_o,
    output logic                            word_v_o,
    output logic       [              31:0] word_o,
    output logic                            word_last_o,
    output logic                            bad_o,
    output logic                            broken_o,
    output logic       [SNAP_SEG_IDX_W-1:0] broken_seg_o,
    output logic       [              15:0] broken_pos_o,
    output logic       [              31:0] broken_seen_o,
    // Select pass
    output logic                            sel_done_o,
    output logic       [              31:0] readback_o,
    // Chain-length test
    output logic                            test_done_o,
    output logic                            test_bad_o,
    output logic       [    SNAP_LEN_W-1:0] test_len_o,
    output logic                            test_returned_o,
    output logic                            test_pattern_o,
    output logic       [    SNAP_LEN_W-1:0] result_len_o,
    output logic                            result_returned_o,
    output logic                            result_pattern_o,
    output logic                            test_ended_o
);

  localparam int unsigned LanesMaxLog2 = $clog2(CHAIN_W);
  localparam logic [31:0] SegMask = snap_cfg_reset(SEGMENTS, 6'(CHAIN_W)).mask;
  // The test marker: lane j is j mod 2.
  function automatic logic [CHAIN_W-1:0] test_marker();
    logic [CHAIN_W-1:0] marker;
    for (int lane = 0; lane < CHAIN_W; lane++) begin
      marker[lane] = lane[0];
    end
    return marker;
  endfunction

  localparam logic [CHAIN_W-1:0] Marker = test_marker();
  localparam logic [SNAP_CNT_W-1:0] LastSelect = SNAP_CNT_W'(SEGMENTS - 1);

  // -------------------------------------------------------------------------------------------
  // Input flops; the token is delayed once more to frame the beat of its cycle
  // -------------------------------------------------------------------------------------------
  logic                     ret_shift_q;
  snap_mode_e               ret_mode_q;
  logic                     beat_shift_q;
  snap_mode_e               beat_mode_q;
  logic       [CHAIN_W-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_shift_q  <= 1'b0;
      ret_mode_q   <= SNAP_MODE_NONE;
      beat_shift_q <= 1'b0;
      beat_mode_q  <= SNAP_MODE_NONE;
    end else begin
      ret_shift_q  <= chain_ctl_i.shift;
      ret_mode_q   <= chain_ctl_i.mode;
      beat_shift_q <= ret_shift_q;
      beat_mode_q  <= ret_mode_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q <= chain_tail_i;
  end

  // -------------------------------------------------------------------------------------------
  // Dump: word packer
  // -------------------------------------------------------------------------------------------
  logic                     dump_active_q;
  logic                     dump_beat;
  logic [             31:0] pack_q;
  logic [             31:0] pack_d;
  logic [              4:0] beat_idx_q;
  logic [              4:0] beat_last;
  logic                     word_end;
  logic [SNAP_PWORDS_W-1:0] word_count_q;
  logic                     last_word;

  assign dump_beat = dump_active_q && beat_shift_q && beat_mode_q == SNAP_MODE_DUMP;
  assign beat_last = 5'(6'd32 >> geom_i.lanes_log2) - 5'd1;
  assign word_end = dump_beat && beat_idx_q == beat_last;
  assign last_word = word_count_q == geom_i.pwords - SNAP_PWORDS_W'(1);
  assign payload_done_o = word_end && last_word;

  // The newest lanes enter at the top, so the first beat ends in bits [lanes-1:0].
  always_comb begin
    pack_d = {tail_q[0], pack_q[31:1]};
    for (int lanes_log2 = 1; lanes_log2 <= LanesMaxLog2; lanes_log2++) begin
      if (32'(geom_i.lanes_log2) == lanes_log2) begin
        for (int bit_idx = 0; bit_idx < 32; bit_idx++) begin
          if (bit_idx + (1 << lanes_log2) < 32) begin
            pack_d[bit_idx] = pack_q[bit_idx+(1<<lanes_log2)];
          end else begin
            pack_d[bit_idx] = tail_q[bit_idx+(1<<lanes_log2)-32];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_beat) begin
      pack_q <= pack_d;
    end
  end

  logic word_v_q;
  logic word_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_active_q <= 1'b0;
      beat_idx_q    <= '0;
      word_count_q  <= '0;
      word_v_q      <= 1'b0;
      word_last_q   <= 1'b0;
    end else begin
      // A word that ends in the abandon cycle belongs to the abandoned dump: not written.
      word_v_q    <= word_end && !abandon_i;
      word_last_q <= word_end && last_word && !abandon_i;
      if (dump_start_i) begin
        dump_active_q <= 1'b1;
        beat_idx_q    <= '0;
        word_count_q  <= '0;
      end else if (payload_done_o || abandon_i) begin
        dump_active_q <= 1'b0;
      end
      if (dump_beat) begin
        beat_idx_q <= word_end ? '0 : beat_idx_q + 5'd1;
      end
      if (word_end) begin
        word_count_q <= word_count_q + SNAP_PWORDS_W'(1);
      end
    end
  end

  assign word_v_o    = word_v_q;
  assign word_o      = pack_q;
  assign word_last_o = word_last_q;

  // -------------------------------------------------------------------------------------------
  // Header check: the expected records of the mask in segment order
  // -------------------------------------------------------------------------------------------
  logic [              31:0] remain_q;
  logic [              31:0] current_oh;
  logic [      SEGMENTS-1:0] current_low;
  logic [               4:0] data_left_q;
  logic [              31:0] expected_hdr;
  logic [               4:0] expected_data;
  logic [SNAP_SEG_IDX_W-1:0] current_idx;
  logic [ SNAP_PWORDS_W-1:0] word_idx_q;
  logic                      is_header;
  logic                      mismatch;
  logic                      bad_q;
  logic                      current_any;

  cmn_lowest_onehot #(
      .WIDTH(SEGMENTS)
  ) u_current (
      .req_i   (remain_q[SEGMENTS-1:0]),
      .onehot_o(current_low),
      .any_o   (current_any)
  );

  if (SEGMENTS < SNAP_MAX_SEGMENTS) begin : gen_current_pad
    assign current_oh = {{(SNAP_MAX_SEGMENTS - SEGMENTS) {1'b0}}, current_low};
  end else begin : gen_current_full
    assign current_oh = current_low;
  end

  // The expected header and data words of the current record: an AND-OR of constants.
  always_comb begin
    expected_hdr  = '0;
    expected_data = '0;
    current_idx   = '0;
    for (int seg = 0; seg < SNAP_MAX_SEGMENTS; seg++) begin
      if (seg < int'(SEGMENTS) && current_oh[seg]) begin
        expected_hdr  = expected_hdr | snap_header(SEG_ID_TAB[seg], SEG_W_TAB[seg]);
        expected_data = expected_data | 5'(snap_rec_words(int'(SEG_W_TAB[seg])) - 1);
        current_idx   = current_idx | SNAP_SEG_IDX_W'(seg);
      end
    end
  end

  assign is_header = data_left_q == '0;
  assign mismatch  = word_v_q && is_header && (pack_q != expected_hdr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q    <= '0;
      data_left_q <= '0;
      word_idx_q  <= '0;
      bad_q       <= 1'b0;
    end else begin
      if (dump_start_i) begin
        remain_q    <= mask_i & SegMask;
        data_left_q <= '0;
        word_idx_q  <= '0;
        bad_q       <= 1'b0;
      end else begin
        if (word_v_q) begin
          word_idx_q <= word_idx_q + SNAP_PWORDS_W'(1);
          if (is_header) begin
            data_left_q <= expected_data;
          end else begin
            data_left_q <= data_left_q - 5'd1;
            if (data_left_q == 5'd1) begin
              remain_q <= remain_q & ~current_oh;
            end
          end
        end
        if (mismatch || abandon_i) begin
          bad_q <= 1'b1;
        end
      end
    end
  end

  assign bad_o         = bad_q;
  assign broken_o      = mismatch || abandon_i;
  assign broken_seg_o  = current_idx;
  assign broken_pos_o  = 16'(abandon_i ? word_count_q : word_idx_q);
  assign broken_seen_o = abandon_i ? '0 : pack_q;

  // -------------------------------------------------------------------------------------------
  // Select pass: the old select bits come back, segment 0's first
  // -------------------------------------------------------------------------------------------
  logic [          31:0] readback_q;
  logic [SNAP_CNT_W-1:0] readback_idx_q;
  logic                  select_beat;

  assign select_beat = beat_shift_q && beat_mode_q == SNAP_MODE_SELECT;
  assign sel_done_o  = select_beat && readback_idx_q == LastSelect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q     <= '0;
      readback_idx_q <= '0;
    end else begin
      if (select_start_i) begin
        readback_q     <= '0;
        readback_idx_q <= '0;
      end else if (select_beat) begin
        readback_q[readback_idx_q] <= tail_q[0];
        readback_idx_q             <= readback_idx_q + SNAP_CNT_W'(1);
      end
    end
  end

  assign readback_o = readback_q;

  // -------------------------------------------------------------------------------------------
  // Chain-length test: cycles from the first token to the first beat back, less 2
  // -------------------------------------------------------------------------------------------
  localparam logic [SNAP_LEN_W-1:0] TestTimeout = SNAP_LEN_W'(SNAP_TEST_TIMEOUT);

  logic                  testing_q;
  logic [SNAP_LEN_W-1:0] test_cnt_q;
  logic                  test_first_q;  // the first beat is back
  logic [SNAP_LEN_W-1:0] test_f_q;
  logic                  test_pat0_q;
  logic                  test_beat;
  logic                  test_second;
  logic                  test_timeout;
  logic [SNAP_LEN_W-1:0] len_q;
  logic                  returned_q;
  logic                  pattern_q;
  logic                  ended_q;
  logic                  test_bad;
  logic                  test_pattern_now;

  assign test_beat = testing_q && beat_shift_q && beat_mode_q == SNAP_MODE_TEST;
  assign test_second = test_beat && test_first_q;
  assign test_timeout = testing_q && !test_second && test_cnt_q == TestTimeout;
  assign test_done_o = test_second || test_timeout;
  assign test_bad     = test_timeout || !test_pat0_q || tail_q != Marker ||
      test_f_q != SNAP_LEN_W'(SEGMENTS);
  assign test_bad_o = test_done_o && test_bad;
  assign test_pattern_now = test_second && test_pat0_q && tail_q == Marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      testing_q    <= 1'b0;
      test_cnt_q   <= '0;
      test_first_q <= 1'b0;
      test_f_q     <= '0;
      test_pat0_q  <= 1'b0;
      len_q        <= '0;
      returned_q   <= 1'b0;
      pattern_q    <= 1'b0;
      ended_q      <= 1'b0;
    end else begin
      if (test_start_i) begin
        testing_q    <= 1'b1;
        test_cnt_q   <= '0;
        test_first_q <= 1'b0;
      end else if (testing_q) begin
        test_cnt_q <= test_cnt_q + SNAP_LEN_W'(1);
        if (test_beat && !test_first_q) begin
          test_first_q <= 1'b1;
          test_f_q     <= test_cnt_q - SNAP_LEN_W'(2);
          test_pat0_q  <= tail_q == ~Marker;
        end
        if (test_done_o) begin
          testing_q  <= 1'b0;
          ended_q    <= 1'b1;
          returned_q <= test_second;
          len_q      <= test_second ? test_f_q : '0;
          pattern_q  <= test_pattern_now;
        end
      end
    end
  end

  // In the end cycle the outputs show the result the flops take at its end.
  // The end cycle's result for the fault record; the register shows it from the next cycle.
  assign test_len_o        = test_second ? test_f_q : '0;
  assign test_returned_o   = test_second;
  assign test_pattern_o    = test_pattern_now;
  assign result_len_o      = len_q;
  assign result_returned_o = returned_q;
  assign result_pattern_o  = pattern_q;
  assign test_ended_o      = ended_q;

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

  // Every header is checked against a selected segment; the walk ends with the payload.
  a_header_has_record :
  assert property (word_v_q && is_header |-> current_any);
  a_walk_ends_with_payload :
  assert property (word_last_q |-> data_left_q == 5'd1 && (remain_q & ~current_oh) == '0);
  a_framing_known :
  assert property (!$isunknown({beat_shift_q, beat_mode_q}));
  a_no_dump_start_while_active :
  assert property (dump_start_i |-> !dump_active_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
