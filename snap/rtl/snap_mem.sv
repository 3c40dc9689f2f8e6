// snap_mem: snapshot memory of the chain controller. Payload words are gathered into 128-bit
// lines and written into the dump's slot, its header line last; slots follow each other as a
// ring or stop when full. One RAM port behind input flops serves the dump and the readout.

module snap_mem
  import snap_pkg::*;
#(
    parameter  int unsigned SNAP_WORDS = SNAP_DEF_WORDS,
    localparam int unsigned Lines      = SNAP_WORDS / SNAP_LINE_WORDS,
    localparam int unsigned LineW      = (Lines > 1) ? $clog2(Lines) : 1
) (
    input  logic                                clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                accept_i,
    input  logic       [                   1:0] source_i,
    input  logic                                cap_cycle_i,
    input  logic       [                  63:0] time_i,
    input  logic       [                  31:0] mask_i,
    input  logic                                stop_i,
    // Of the geometry the memory uses the payload words and the slot lines.
    // verilator lint_off UNUSEDSIGNAL
    input  snap_geom_t                          geom_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                word_v_i,
    input  logic       [                  31:0] word_i,
    input  logic                                word_last_i,
    input  logic                                bad_i,
    input  logic                                abandon_i,
    input  logic                                empty_i,
    input  logic                                rd_req_i,
    input  logic       [             LineW-1:0] rd_line_i,
    output logic       [SNAP_LINE_WORDS*32-1:0] rd_data_o,
    output logic                                done_o,
    output logic                                full_evt_o,
    output logic                                full_o,
    output logic                                nofit_o,
    output logic                                wrapped_o,
    output logic       [               LineW:0] next_o,
    output logic       [               LineW:0] valid_o,
    output logic       [             LineW-1:0] last_o,
    output logic       [                  15:0] held_o,
    output logic       [                  15:0] seq_o
);

  if (SNAP_WORDS < 8 || SNAP_WORDS > 16384 || (SNAP_WORDS & (SNAP_WORDS - 1)) != 0)
  begin : gen_bad_words
    $fatal(1, "snap_mem: SNAP_WORDS must be a power of two from 8 to 16384");
  end

  localparam int unsigned PosW = LineW + 2;  // line sums up to 2 * Lines
  localparam logic [PosW-1:0] LinesPos = PosW'(Lines);
  localparam logic [15:0] HeldMax = '1;

  // -------------------------------------------------------------------------------------------
  // Slot of the running dump, its header fields
  // -------------------------------------------------------------------------------------------
  logic [  LineW:0] next_q;
  logic             nofit_q;
  logic             wrapped_q;
  logic [  LineW:0] valid_q;
  logic [LineW-1:0] last_q;
  logic [     15:0] held_q;
  logic [     15:0] seq_q;
  logic [LineW-1:0] start_q;
  logic             wrap_this_q;
  logic [      1:0] source_q;
  logic [     63:0] cap_time_q;

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      source_q <= source_i;
    end
    if (cap_cycle_i) begin
      cap_time_q <= time_i;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Line buffer and the RAM's input flops
  // -------------------------------------------------------------------------------------------
  logic [   SNAP_LINE_WORDS-1:0][31:0] line_q;
  logic [   SNAP_LINE_WORDS-1:0][31:0] line_d;
  logic [     SNAP_PWORDS_W-1:0]       words_q;
  logic                                flush;
  logic                                write_line;
  logic                                hdr_pend_q;
  logic [             LineW-1:0]       line_addr;
  logic [SNAP_LINE_WORDS*32-1:0]       header_line;

  always_comb begin
    line_d = line_q;
    if (word_v_i) begin
      line_d[words_q[1:0]] = word_i;
    end
  end

  assign flush = (word_v_i && word_last_i) || abandon_i;
  assign write_line = (word_v_i && words_q[1:0] == 2'd3) || flush;
  assign line_addr = start_q + LineW'(1) + LineW'(words_q >> 2);
  assign header_line = {
    seq_q, 1'b0, bad_i, source_q, geom_i.pwords, mask_i, cap_time_q[63:32], cap_time_q[31:0]
  };

  logic                          ram_en_q;
  logic                          ram_we_q;
  logic                          ram_hdr_q;
  logic [             LineW-1:0] ram_addr_q;
  logic [SNAP_LINE_WORDS*32-1:0] ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q   <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_hdr_q  <= 1'b0;
      hdr_pend_q <= 1'b0;
    end else begin
      ram_en_q   <= write_line || hdr_pend_q || rd_req_i;
      ram_we_q   <= write_line || hdr_pend_q;
      ram_hdr_q  <= !write_line && hdr_pend_q;
      // A header write waits while a line write holds the port, so it is never lost.
      hdr_pend_q <= flush || (hdr_pend_q && write_line);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_line) begin
      ram_addr_q  <= line_addr;
      ram_wdata_q <= line_d;
    end else if (hdr_pend_q) begin
      ram_addr_q  <= start_q;
      ram_wdata_q <= header_line;
    end else if (rd_req_i) begin
      ram_addr_q <= rd_line_i;
    end
  end

  // Words of the running dump and the line buffer; unfilled words of a last line stay 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      line_q  <= '0;
    end else begin
      if (accept_i) begin
        words_q <= '0;
        line_q  <= '0;
      end else begin
        if (word_v_i) begin
          words_q <= words_q + SNAP_PWORDS_W'(1);
        end
        line_q <= write_line ? '0 : line_d;
      end
    end
  end

  cmn_hist_ram #(
      .WIDTH(SNAP_LINE_WORDS * 32),
      .DEPTH(Lines)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(rd_data_o)
  );

  // -------------------------------------------------------------------------------------------
  // Slots: the done cycle is the one whose RAM write is the header line
  // -------------------------------------------------------------------------------------------
  logic [PosW-1:0] slot_end;
  logic [PosW-1:0] slot_after;
  logic            wrapped_d;
  logic            nofit_d;

  assign done_o     = ram_en_q && ram_we_q && ram_hdr_q;
  assign slot_end   = PosW'(start_q) + PosW'(geom_i.lines);
  assign slot_after = slot_end + PosW'(geom_i.lines);
  assign nofit_d    = slot_after > LinesPos;
  assign wrapped_d  = wrapped_q || wrap_this_q;
  assign full_evt_o = done_o && stop_i && (nofit_d || wrapped_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q      <= '0;
      nofit_q     <= 1'b0;
      wrapped_q   <= 1'b0;
      valid_q     <= '0;
      last_q      <= '0;
      held_q      <= '0;
      seq_q       <= '0;
      start_q     <= '0;
      wrap_this_q <= 1'b0;
    end else begin
      if (accept_i) begin
        // A ring dump whose slot would pass the end starts again at line 0.
        start_q     <= (!stop_i && nofit_q) ? '0 : LineW'(next_q);
        wrap_this_q <= !stop_i && nofit_q;
      end
      if (empty_i) begin
        next_q    <= '0;
        nofit_q   <= 1'b0;
        wrapped_q <= 1'b0;
        valid_q   <= '0;
        last_q    <= '0;
        held_q    <= '0;
      end else if (done_o) begin
        next_q    <= (LineW + 1)'(slot_end);
        nofit_q   <= nofit_d;
        wrapped_q <= wrapped_d;
        if (PosW'(valid_q) < slot_end) begin
          valid_q <= (LineW + 1)'(slot_end);
        end
        last_q <= start_q;
        if (!wrapped_d && held_q != HeldMax) begin
          held_q <= held_q + 16'd1;
        end
        seq_q <= seq_q + 16'd1;
      end
    end
  end

  assign full_o    = stop_i && (nofit_q || wrapped_q);
  assign nofit_o   = nofit_q;
  assign wrapped_o = wrapped_q;
  assign next_o    = next_q;
  assign valid_o   = valid_q;
  assign last_o    = last_q;
  assign held_o    = held_q;
  assign seq_o     = seq_q;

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

  // Capture and readout never meet on the RAM port; every write stays in its slot.
  a_no_read_and_write :
  assert property (!(rd_req_i && (write_line || hdr_pend_q)));
  // No line write follows the flush that ends a dump: the header line has the port to itself.
  a_header_alone :
  assert property (hdr_pend_q |-> !write_line);
  a_write_in_slot :
  assert property (write_line |-> PosW'(line_addr) < slot_end && PosW'(line_addr) < LinesPos);
  a_slot_fits :
  assert property (done_o |-> slot_end <= LinesPos);
  a_no_empty_in_dump :
  assert property (empty_i |-> !hdr_pend_q && !ram_hdr_q);
  a_valid_bound :
  assert property (32'(valid_q) <= Lines);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
