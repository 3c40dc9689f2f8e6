// ddr3_decode: stage D command decode of every DFI slot into ddr3_cmd_t: command, ranks, bank,
// address, auto-precharge and burst chop, per-rank CKE of this and the previous slot (also across
// the DFI cycle boundary) and the self-refresh state; reserved MRS opcodes become DCMD_RSVD.

module ddr3_decode
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned RANKS  = DT_RANKS,
    parameter type         slot_t = ddr3_pkg::ddr3_slot_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  slot_t     [PHASES-1:0] slot_i,
    input  logic                   dram_rst_i,
    // MR0 burst mode of each rank at the start of the cycle, from the mode unit.
    input  bl_mode_e  [ RANKS-1:0] bl_mode_i,
    // This cycle's decode, for the mode unit's MRS tracking.
    output ddr3_cmd_t [PHASES-1:0] cmd_d_o,
    output ddr3_cmd_t [PHASES-1:0] cmd_o
);

  localparam int unsigned RowW = $bits(slot_i[0].address);

  if ((RANKS < 1) || (RANKS > DT_MAX_RANKS)) begin : gen_bad_ranks
    $fatal(1, "ddr3_decode: RANKS must be 1 to 4");
  end
  if ($bits(slot_i[0].cke) != RANKS) begin : gen_bad_cke_w
    $fatal(1, "ddr3_decode: slot_t.cke must have RANKS bits");
  end
  if ((RowW < 13) || (RowW > DT_MAX_ROW_W)) begin : gen_bad_row_w
    $fatal(1, "ddr3_decode: slot_t.address must be 13 to 16 bits");
  end

  // Encodings of {ras_n, cas_n, we_n}.
  localparam logic [2:0] EncMrs = 3'b000;
  localparam logic [2:0] EncRef = 3'b001;
  localparam logic [2:0] EncPre = 3'b010;
  localparam logic [2:0] EncAct = 3'b011;
  localparam logic [2:0] EncWr = 3'b100;
  localparam logic [2:0] EncRd = 3'b101;
  localparam logic [2:0] EncZq = 3'b110;
  localparam int unsigned BitAp = 10;
  localparam int unsigned BitBc = 12;

  // Whether an MRS opcode is one the standard reserves.
  // verilator lint_off UNUSEDSIGNAL
  // Only the opcode bits with reserved values are read.
  function automatic logic mrs_reserved(logic [DT_BANK_W-1:0] bank, logic [DT_MAX_ROW_W-1:0] addr);
    logic reserved;
    reserved = 1'b0;
    if (bank[2]) begin
      reserved = 1'b1;
    end else begin
      case (bank[1:0])
        2'd0: begin
          if (addr[1:0] == 2'b11) begin
            reserved = 1'b1;
          end
          if (!addr[2] && (addr[6:4] == 3'd0)) begin
            reserved = 1'b1;
          end
          if (addr[2] && (addr[6:4] > 3'd4)) begin
            reserved = 1'b1;
          end
        end
        2'd1: begin
          if (addr[4:3] == 2'b11) begin
            reserved = 1'b1;
          end
        end
        2'd3: begin
          if (addr[1:0] != 2'b00) begin
            reserved = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
    return reserved;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic      [ RANKS-1:0] cke_last_q;
  logic      [ RANKS-1:0] cke_last_d;
  logic      [ RANKS-1:0] self_ref_q;
  logic      [ RANKS-1:0] self_ref_d;
  ddr3_cmd_t [PHASES-1:0] cmd_d;
  // After rst_ni the tap and the previous-slot flops hold reset values, not the pins: the CKE of
  // a running controller is unknown until the tap has captured it once, so the first cycle from
  // the pins takes its own slot 0 CKE as the previous one and a reset shows no CKE edge.
  logic                   tap_real_q;
  logic                   cke_last_real_q;

  always_comb begin
    logic [RANKS-1:0] cke_prev;
    logic [RANKS-1:0] self_ref;
    cke_prev = cke_last_real_q ? cke_last_q : slot_i[0].cke;
    // The DRAM's reset ends self-refresh at once, for every slot of the cycle.
    self_ref = dram_rst_i ? '0 : self_ref_q;
    for (int slot = 0; slot < PHASES; slot++) begin
      logic  [             2:0] enc;
      logic  [       RANKS-1:0] sel;
      logic  [       RANKS-1:0] cke;
      logic  [DT_MAX_RANKS-1:0] cke_all;
      logic  [DT_MAX_RANKS-1:0] prev_all;
      logic  [DT_MAX_RANKS-1:0] sr_all;
      logic  [DT_MAX_ROW_W-1:0] addr;
      logic  [   DT_RANK_W-1:0] rank_lo;
      logic  [   DT_RANK_W-1:0] rank_cke;
      logic                     any_cke;
      logic                     is_ref;
      dcmd_e                    bus_cmd;
      enc            = {slot_i[slot].ras_n, slot_i[slot].cas_n, slot_i[slot].we_n};
      sel            = ~slot_i[slot].cs_n;
      cke            = slot_i[slot].cke;
      addr           = '0;
      addr[RowW-1:0] = slot_i[slot].address;
      cke_all        = DT_MAX_RANKS'(cke);
      prev_all       = DT_MAX_RANKS'(cke_prev);
      sr_all         = DT_MAX_RANKS'(self_ref);
      rank_lo        = '0;
      rank_cke       = '0;
      any_cke        = 1'b0;
      for (int rank = RANKS - 1; rank >= 0; rank--) begin
        if (sel[rank]) begin
          rank_lo = DT_RANK_W'(rank);
        end
        if (cke[rank] != cke_prev[rank]) begin
          rank_cke = DT_RANK_W'(rank);
          any_cke  = 1'b1;
        end
      end

      bus_cmd = DCMD_NOP;
      is_ref  = 1'b0;
      if (sel != '0) begin
        case (enc)
          EncMrs:  bus_cmd = mrs_reserved(slot_i[slot].bank, addr) ? DCMD_RSVD : DCMD_MRS;
          EncRef: begin
            is_ref  = 1'b1;
            bus_cmd = (prev_all[rank_lo] && !cke_all[rank_lo]) ? DCMD_SRE : DCMD_REF;
          end
          EncPre:  bus_cmd = addr[BitAp] ? DCMD_PREA : DCMD_PRE;
          EncAct:  bus_cmd = DCMD_ACT;
          EncWr:   bus_cmd = DCMD_WR;
          EncRd:   bus_cmd = DCMD_RD;
          EncZq:   bus_cmd = addr[BitAp] ? DCMD_ZQCL : DCMD_ZQCS;
          default: bus_cmd = DCMD_NOP;
        endcase
      end

      cmd_d[slot]           = '0;
      cmd_d[slot].rank_mask = DT_MAX_RANKS'(sel);
      cmd_d[slot].bank      = slot_i[slot].bank;
      cmd_d[slot].addr      = addr;
      cmd_d[slot].cke_prev  = DT_MAX_RANKS'(cke_prev);
      cmd_d[slot].cke       = DT_MAX_RANKS'(cke);
      cmd_d[slot].self_ref  = DT_MAX_RANKS'(self_ref);
      if (bus_cmd != DCMD_NOP) begin
        cmd_d[slot].cmd  = bus_cmd;
        cmd_d[slot].rank = rank_lo;
        if ((bus_cmd == DCMD_RD) || (bus_cmd == DCMD_WR)) begin
          cmd_d[slot].ap = addr[BitAp];
          case (bl_mode_i[rank_lo])
            BLMODE_BC4: cmd_d[slot].bc4 = 1'b1;
            BLMODE_OTF: cmd_d[slot].bc4 = !addr[BitBc];
            default: cmd_d[slot].bc4 = 1'b0;
          endcase
        end
      end else if (any_cke) begin
        cmd_d[slot].rank = rank_cke;
        if (!cke_all[rank_cke]) begin
          cmd_d[slot].cmd = DCMD_PDE;
        end else if (sr_all[rank_cke]) begin
          cmd_d[slot].cmd = DCMD_SRX;
        end else begin
          cmd_d[slot].cmd = DCMD_PDX;
        end
      end else begin
        cmd_d[slot].cmd = DCMD_NOP;
      end
      cmd_d[slot].valid = (cmd_d[slot].cmd != DCMD_NOP);

      // Self-refresh: entered by a REF with CKE falling on the rank, left when CKE rises.
      for (int rank = 0; rank < RANKS; rank++) begin
        if (cke_prev[rank] && !cke[rank] && sel[rank] && is_ref) begin
          self_ref[rank] = 1'b1;
        end else if (!cke_prev[rank] && cke[rank]) begin
          self_ref[rank] = 1'b0;
        end
      end
      cke_prev = cke;
    end
    cke_last_d = cke_prev;
    self_ref_d = dram_rst_i ? '0 : self_ref;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cke_last_q      <= '0;
      tap_real_q      <= 1'b0;
      cke_last_real_q <= 1'b0;
      self_ref_q      <= '0;
      cmd_o           <= '0;
    end else begin
      cke_last_q      <= cke_last_d;
      tap_real_q      <= 1'b1;
      cke_last_real_q <= tap_real_q;
      self_ref_q      <= self_ref_d;
      cmd_o           <= cmd_d;
    end
  end

  assign cmd_d_o = cmd_d;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  for (genvar slot = 0; slot < PHASES; slot++) begin : gen_slot_asserts
    // A decoded command names a rank it applies to; auto-precharge and burst chop only on a
    // column command; valid is exactly "not NOP".
    a_valid_is_not_nop :
    assert property (cmd_o[slot].valid == (cmd_o[slot].cmd != DCMD_NOP));
    a_ap_only_column :
    assert property ((cmd_o[slot].ap || cmd_o[slot].bc4) |->
                     ((cmd_o[slot].cmd == DCMD_RD) || (cmd_o[slot].cmd == DCMD_WR)));
    a_bus_cmd_has_rank :
    assert property ((cmd_o[slot].cmd inside {DCMD_ACT, DCMD_RD, DCMD_WR, DCMD_PRE, DCMD_PREA,
                                              DCMD_REF, DCMD_SRE, DCMD_MRS, DCMD_ZQCL,
                                              DCMD_ZQCS, DCMD_RSVD}) |->
                     cmd_o[slot].rank_mask[cmd_o[slot].rank]);
    a_cke_event_changes :
    assert property ((cmd_o[slot].cmd inside {DCMD_PDE, DCMD_PDX, DCMD_SRX}) |->
                     (cmd_o[slot].cke[cmd_o[slot].rank] != cmd_o[slot].cke_prev[cmd_o[slot].rank]));
    a_ranks_in_range :
    assert property ((cmd_o[slot].rank_mask >> RANKS) == '0);
  end
  // CKE of slot 0 continues from the last slot of the previous cycle.
  a_cke_across_cycles :
  assert property (cke_last_real_q |=> cmd_o[0].cke_prev == $past(cmd_o[PHASES-1].cke));
  // The first cycle from the pins after a reset shows no CKE edge at slot 0.
  a_no_edge_after_reset :
  assert property (!cke_last_real_q |=> cmd_o[0].cke_prev == cmd_o[0].cke);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
