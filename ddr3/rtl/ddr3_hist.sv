// ddr3_hist: command history of the DDR3 command-timing checker on the common history ring.
// One entry per E cycle with a command in any slot: every slot's decoded command and the
// 64-bit time. Frozen after the trigger, read out, re-armed by command.

module ddr3_hist
  import cmn_pkg::*;
  import ddr3_pkg::*;
  import ddr3_reg_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned HIST_DEPTH = DT_HIST_DEPTH,
    localparam int unsigned EntryWords = ddr3_reg_pkg::ddr3_entry_words(PHASES),
    localparam int unsigned PosW = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  ddr3_cmd_t [       PHASES-1:0] cmd_i,
    input  logic      [   CMN_TIME_W-1:0] time_i,
    input  logic                          trig_i,
    input  logic      [             15:0] freeze_count_i,
    input  logic                          rearm_i,
    input  logic                          rd_req_i,
    input  logic      [         PosW-1:0] rd_index_i,
    output logic      [EntryWords*32-1:0] rd_data_o,
    output cmn_hist_e                     state_o,
    output logic      [           PosW:0] valid_o,
    output logic      [         PosW-1:0] wptr_o,
    output logic                          trig_placed_o,
    output logic      [           PosW:0] trig_index_o,
    output logic                          frozen_o
);

  localparam int unsigned SlotWordsEnd = HIST_SLOT0_WORD + PHASES + 1;
  localparam int unsigned EntryW = 32 * SlotWordsEnd;

  if (PHASES != 1 && PHASES != 2 && PHASES != 4) begin : gen_bad_phases
    $fatal(1, "ddr3_hist: PHASES must be 1, 2 or 4");
  end
  if (SlotWordsEnd > EntryWords) begin : gen_bad_entry_words
    $fatal(1, "ddr3_hist: the entry does not fit ENTRY_WORDS words");
  end

  // Word 0 and 1 the time, word 2 + p the bus fields of slot p, then the CKE word.
  logic [SlotWordsEnd-1:0][31:0] entry_words;
  logic [      EntryW-1:0]       entry;
  logic [      EntryW-1:0]       rd_entry;
  logic                          wr;

  always_comb begin
    entry_words = '0;
    entry_words[HIST_TIME_LO_WORD] = time_i[31:0];
    entry_words[HIST_TIME_HI_WORD] = time_i[63:32];
    for (int slot = 0; slot < PHASES; slot++) begin
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_VALID_LSB] = cmd_i[slot].valid;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_CMD_LSB+:HSLOT_CMD_W] = cmd_i[slot].cmd;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_RANK_MASK_LSB+:HSLOT_RANK_MASK_W] =
          cmd_i[slot].rank_mask;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_RANK_LSB+:HSLOT_RANK_W] = cmd_i[slot].rank;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_BANK_LSB+:HSLOT_BANK_W] = cmd_i[slot].bank;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_ADDR_LSB+:HSLOT_ADDR_W] = cmd_i[slot].addr;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_AP_LSB] = cmd_i[slot].ap;
      entry_words[HIST_SLOT0_WORD+slot][HSLOT_BC4_LSB] = cmd_i[slot].bc4;
      entry_words[HIST_SLOT0_WORD+PHASES][HCKE_SLOT_W*slot+:HCKE_SLOT_W] = cmd_i[slot].cke;
    end
  end

  assign entry = entry_words;

  // Cycles of NOP/DES only with CKE unchanged carry no command and write no entry.
  always_comb begin
    wr = 1'b0;
    for (int slot = 0; slot < PHASES; slot++) begin
      wr = wr | cmd_i[slot].valid;
    end
  end

  cmn_hist_ring #(
      .WIDTH(EntryW),
      .DEPTH(HIST_DEPTH),
      .CNT_W(16)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          (wr),
      .entry_i       (entry),
      .trig_i        (trig_i),
      .freeze_count_i(freeze_count_i),
      .rearm_i       (rearm_i),
      .rd_req_i      (rd_req_i),
      .rd_index_i    (rd_index_i),
      .rd_data_o     (rd_entry),
      .state_o       (state_o),
      .valid_o       (valid_o),
      .wptr_o        (wptr_o),
      .trig_placed_o (trig_placed_o),
      .trig_index_o  (trig_index_o),
      .frozen_o      (frozen_o)
  );

  // Words past the CKE word read 0.
  assign rd_data_o = (EntryWords * 32)'(rd_entry);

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

  // A cycle with a command in any slot is an entry; the decode marks a slot with a command.
  for (genvar slot = 0; slot < PHASES; slot++) begin : gen_slot_asserts
    a_valid_is_command :
    assert property (cmd_i[slot].valid == (cmd_i[slot].cmd != DCMD_NOP));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
