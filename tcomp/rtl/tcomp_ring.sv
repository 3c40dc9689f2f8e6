// tcomp_ring: the word ring of the trace compressor on the common RAM wrapper: write position,
// valid words, the table of sync points still held (oldest first), the trigger's position,
// the stream's tail, and readout by word index from the oldest valid word.

module tcomp_ring
  import tcomp_pkg::*;
#(
    parameter  int unsigned WORD_W     = 128,
    parameter  int unsigned RING_WORDS = 1024,
    parameter  int unsigned PW         = 19,
    localparam int unsigned AddrW      = $clog2(RING_WORDS)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                wr_i,
    input  logic [  WORD_W-1:0] word_i,
    input  logic [         8:0] word_bits_i,
    input  logic                sync_push_i,
    input  logic                trig_place_i,
    input  logic [      PW-1:0] tok_pos_i,
    input  logic                rd_req_i,
    input  logic [   AddrW-1:0] rd_index_i,
    output logic [  WORD_W-1:0] rd_data_o,
    output logic [     AddrW:0] valid_o,
    output logic [   AddrW-1:0] wptr_o,
    output logic [TC_CNT_W-1:0] words_o,
    output logic                wrapped_o,
    output logic [         8:0] tail_o,
    output logic                sync_valid_o,
    output logic [        15:0] sync_index_o,
    output logic [         7:0] sync_bit_o,
    output logic [        15:0] trig_index_o,
    output logic [         7:0] trig_bit_o
);

  localparam int unsigned LgWord = $clog2(WORD_W);
  localparam int unsigned SeqW = PW - LgWord;  // stream word numbers, modulo 4 * RING_WORDS
  localparam int unsigned SlotW = $clog2(TC_SYNC_SLOTS);
  localparam logic [TC_CNT_W-1:0] CountMax = '1;

  if (SeqW != AddrW + 2) begin : gen_bad_pw
    $fatal(1, "tcomp_ring: PW must be clog2(RING_WORDS * WORD_W) + 2");
  end
  if (AddrW > 16) begin : gen_bad_depth
    $fatal(1, "tcomp_ring: RING_WORDS must fit the 16-bit word index");
  end

  // -------------------------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------------------------
  logic [    SeqW-1:0] seq_q;  // stream word number of the next word written
  logic                full_q;  // RING_WORDS words or more written
  logic                wrapped_q;
  logic [TC_CNT_W-1:0] words_q;
  logic [         8:0] tail_q;
  logic [    SeqW-1:0] oldest_seq;  // stream word number of the oldest valid word
  logic [    SeqW-1:0] lost_seq;  // the word a write overwrites once the ring is full
  logic [   AddrW-1:0] wptr;

  assign wptr       = seq_q[AddrW-1:0];
  assign lost_seq   = seq_q - SeqW'(RING_WORDS);
  assign oldest_seq = full_q ? lost_seq : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q     <= '0;
      full_q    <= 1'b0;
      wrapped_q <= 1'b0;
      words_q   <= '0;
      tail_q    <= '0;
    end else if (clear_i) begin
      seq_q     <= '0;
      full_q    <= 1'b0;
      wrapped_q <= 1'b0;
      words_q   <= '0;
      tail_q    <= '0;
    end else if (wr_i) begin
      seq_q     <= seq_q + 1'b1;
      full_q    <= full_q || (wptr == AddrW'(RING_WORDS - 1));
      wrapped_q <= wrapped_q || full_q;
      tail_q    <= word_bits_i;
      if (words_q != CountMax) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Sync table: positions of the sync tokens whose first word is held, oldest at the head
  // -------------------------------------------------------------------------------------------
  logic [SeqW-1:0] slot_seq_q[TC_SYNC_SLOTS];
  logic [LgWord-1:0] slot_bit_q[TC_SYNC_SLOTS];
  logic [SlotW-1:0] head_q;
  logic [SlotW:0] count_q;
  logic [SlotW-1:0] push_slot;
  logic pop;

  assign push_slot = head_q + SlotW'(count_q);
  // A write into a full ring loses the oldest word: a sync token starting there is gone.
  assign pop = wr_i && full_q && (count_q != '0) && (slot_seq_q[head_q] == lost_seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (SlotW + 1)'(sync_push_i) - (SlotW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sync_push_i && !clear_i) begin
      slot_seq_q[push_slot] <= tok_pos_i[PW-1:LgWord];
      slot_bit_q[push_slot] <= tok_pos_i[LgWord-1:0];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Trigger position and the registered status
  // -------------------------------------------------------------------------------------------
  logic [  SeqW-1:0] trig_seq_q;
  logic [LgWord-1:0] trig_bit_q;

  always_ff @(posedge clk_i) begin
    if (trig_place_i) begin
      trig_seq_q <= tok_pos_i[PW-1:LgWord];
      trig_bit_q <= tok_pos_i[LgWord-1:0];
    end
  end

  // The distances are taken modulo 4 * RING_WORDS, in SeqW bits, before they are widened.
  logic [SeqW-1:0] sync_dist;
  logic [SeqW-1:0] trig_dist;

  assign sync_dist = slot_seq_q[head_q] - oldest_seq;
  assign trig_dist = trig_seq_q - oldest_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_valid_o <= 1'b0;
      sync_index_o <= '0;
      sync_bit_o   <= '0;
      trig_index_o <= '0;
      trig_bit_o   <= '0;
    end else begin
      sync_valid_o <= count_q != '0;
      sync_index_o <= 16'(sync_dist);
      sync_bit_o   <= 8'(slot_bit_q[head_q]);
      trig_index_o <= 16'(trig_dist);
      trig_bit_o   <= 8'(trig_bit_q);
    end
  end

  assign valid_o   = full_q ? (AddrW + 1)'(RING_WORDS) : (AddrW + 1)'(wptr);
  assign wptr_o    = wptr;
  assign words_o   = words_q;
  assign wrapped_o = wrapped_q;
  assign tail_o    = tail_q;

  // -------------------------------------------------------------------------------------------
  // RAM port: inputs are flops; writes and reads never meet (capture and readout are apart)
  // -------------------------------------------------------------------------------------------
  logic              ram_en_q;
  logic              ram_we_q;
  logic [ AddrW-1:0] ram_addr_q;
  logic [WORD_W-1:0] ram_wdata_q;
  logic [ AddrW-1:0] rd_pos;

  assign rd_pos = (full_q ? wptr : '0) + rd_index_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= (wr_i && !clear_i) || rd_req_i;
      ram_we_q <= wr_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_addr_q  <= wr_i ? wptr : rd_pos;
    ram_wdata_q <= word_i;
  end

  cmn_hist_ram #(
      .WIDTH(WORD_W),
      .DEPTH(RING_WORDS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(rd_data_o)
  );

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

  // A read and a write never want the single port in one cycle.
  a_port_apart :
  assert property (!(wr_i && rd_req_i));
  // The sync table never fills: sync tokens are SYNC_MIN words apart.
  a_table_room :
  assert property (!(sync_push_i && count_q == (SlotW + 1)'(TC_SYNC_SLOTS)));
  a_count_bound :
  assert property (32'(count_q) <= TC_SYNC_SLOTS);
  // The oldest sync point is held or still on its way from the packer (a word or two).
  a_oldest_held :
  assert property (count_q != '0 && full_q |-> (slot_seq_q[head_q] - lost_seq) <= SeqW'(
      RING_WORDS + 2));
  a_read_in_range :
  assert property (rd_req_i |-> (AddrW + 1)'(rd_index_i) < valid_o);
  a_words_once :
  assert property (wr_i && !clear_i && words_q != CountMax |=> words_q == $past(words_q) + 1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
