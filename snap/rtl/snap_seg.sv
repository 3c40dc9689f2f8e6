// snap_seg: one segment of the snapshot chain, placed next to the registers it watches. Tap
// flops, select bit, capture-and-shift register with its header, and one output stage that is
// the bypass flop when unselected; the token stage delays the control one cycle per segment.

module snap_seg
  import snap_pkg::*;
#(
    parameter int unsigned CHAIN_W = SNAP_CHAIN_W,
    parameter int unsigned SEG_W = SNAP_SEG_W,
    parameter logic [SNAP_ID_W-1:0] SEG_ID = '0
) (
    input  logic                    clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      [  SEG_W-1:0] data_i,
    input  snap_ctl_t               ctl_i,
    input  logic      [CHAIN_W-1:0] chain_i,
    output snap_ctl_t               ctl_o,
    output logic      [CHAIN_W-1:0] chain_o
);

  if (SEG_W < 1 || SEG_W > SNAP_MAX_SEG_W) begin : gen_bad_seg_w
    $fatal(1, "snap_seg: SEG_W must be 1 to 512");
  end
  if (CHAIN_W < 1 || CHAIN_W > SNAP_MAX_CHAIN_W || (CHAIN_W & (CHAIN_W - 1)) != 0)
  begin : gen_bad_chain_w
    $fatal(1, "snap_seg: CHAIN_W must be 1, 2, 4, 8, 16 or 32");
  end

  localparam int unsigned RegW = 32 * snap_rec_words(SEG_W);
  localparam int unsigned LanesMaxLog2 = $clog2(CHAIN_W);
  localparam logic [31:0] Header = snap_header(SEG_ID, SNAP_SEGW_W'(SEG_W));

  // -------------------------------------------------------------------------------------------
  // Tap flops: data_i lands with no logic in front of it.
  // -------------------------------------------------------------------------------------------
  logic [SEG_W-1:0] data_q;

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  // -------------------------------------------------------------------------------------------
  // Token stage and capture countdown
  // -------------------------------------------------------------------------------------------
  snap_ctl_t                  ctl_q;
  logic                       sel_q;
  logic      [SNAP_CNT_W-1:0] wait_q;
  logic                       wait_armed_q;
  logic                       cap_now;
  logic                       cap_later;
  logic                       shift_select;
  logic                       shift_dump;
  logic                       shift_bypass;

  assign cap_now = (ctl_q.cap && ctl_q.cnt == '0) || (wait_armed_q && wait_q == '0);
  assign cap_later = ctl_q.cap && ctl_q.cnt != '0;
  assign shift_select = ctl_q.shift && ctl_q.mode == SNAP_MODE_SELECT;
  assign shift_dump = ctl_q.shift && ctl_q.mode == SNAP_MODE_DUMP;
  assign shift_bypass = ctl_q.shift &&
      ((ctl_q.mode == SNAP_MODE_TEST) || (ctl_q.mode == SNAP_MODE_DUMP && !sel_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q        <= '0;
      sel_q        <= 1'b1;
      wait_q       <= '0;
      wait_armed_q <= 1'b0;
    end else begin
      ctl_q <= ctl_i;
      if (shift_select) begin
        sel_q <= chain_i[0];
      end
      if (cap_later) begin
        wait_armed_q <= 1'b1;
        wait_q       <= ctl_q.cnt - SNAP_CNT_W'(1);
      end else if (wait_armed_q) begin
        wait_armed_q <= wait_q != '0;
        wait_q       <= wait_q - SNAP_CNT_W'(1);
      end
    end
  end

  // The next segment sees the token one cycle later, so its countdown is one less.
  always_comb begin
    ctl_o = ctl_q;
    if (cap_later) begin
      ctl_o.cnt = ctl_q.cnt - SNAP_CNT_W'(1);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Capture-and-shift register: header word, data from bit 32, zeros to the word
  // -------------------------------------------------------------------------------------------
  logic [RegW-1:0] reg_q;
  logic [RegW-1:0] reg_capture;
  logic [RegW-1:0] reg_shifted;

  always_comb begin
    reg_capture            = '0;
    reg_capture[31:0]      = Header;
    reg_capture[32+:SEG_W] = data_q;
  end

  // Shift by the lanes in use toward bit 0, the new lanes from chain_i at the top.
  always_comb begin
    reg_shifted = {chain_i[0], reg_q[RegW-1:1]};
    for (int lanes_log2 = 1; lanes_log2 <= LanesMaxLog2; lanes_log2++) begin
      if (32'(ctl_q.lanes_log2) == lanes_log2) begin
        for (int bit_idx = 0; bit_idx < RegW; bit_idx++) begin
          if (bit_idx + (1 << lanes_log2) < RegW) begin
            reg_shifted[bit_idx] = reg_q[bit_idx+(1<<lanes_log2)];
          end else begin
            reg_shifted[bit_idx] = chain_i[bit_idx+(1<<lanes_log2)-RegW];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cap_now && sel_q) begin
      reg_q <= reg_capture;
    end else if (shift_dump && sel_q) begin
      reg_q <= reg_shifted;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Output stage: the register's low lanes, the select bit, or the bypass of chain_i
  // -------------------------------------------------------------------------------------------
  logic [CHAIN_W-1:0] out_q;

  always_ff @(posedge clk_i) begin
    if (shift_select) begin
      out_q    <= '0;
      out_q[0] <= sel_q;
    end else if (shift_bypass) begin
      out_q <= chain_i;
    end else if (shift_dump) begin
      out_q <= reg_q[CHAIN_W-1:0];
    end
  end

  assign chain_o = out_q;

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

  // The controller never captures and shifts in one cycle, nor sends a second capture while
  // one counts down, nor uses more lanes than the chain has.
  a_no_cap_and_shift :
  assert property (!(cap_now && ctl_q.shift));
  a_no_cap_while_counting :
  assert property (wait_armed_q |-> !ctl_q.cap);
  a_lanes_in_range :
  assert property (shift_dump |-> 32'(ctl_q.lanes_log2) <= LanesMaxLog2);
  a_token_known :
  assert property (!$isunknown(ctl_q));
  // The countdown ends in a capture exactly cnt cycles after the token.
  a_countdown :
  assert property (cap_later |-> ##1 wait_armed_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
