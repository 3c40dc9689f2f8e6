// ddr3_bank_state: state of one bank of one rank in stage E: UNKNOWN/IDLE/OPEN/AUTO, elapsed-time
// counters since its last ACT, precharge, RD and WR, and its bank-state and per-bank timing
// checks for every slot of the cycle that PREA or a REF-class command makes per bank (ACT_OPEN,
// CMD_CLOSED, tRP, tRAS, tRTP, tWR); tRCD and tRC read its ACT counter in the rules unit.

module ddr3_bank_state
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            dram_rst_i,
    // Executed commands of each slot that reach this bank (PRE covers PREA, REF-class covers
    // REF, SRE, MRS, ZQCL and ZQCS to the rank).
    input  logic           [  PHASES-1:0]                                   act_i,
    input  logic           [  PHASES-1:0]                                   rd_i,
    input  logic           [  PHASES-1:0]                                   wr_i,
    input  logic           [  PHASES-1:0]                                   pre_i,
    input  logic           [  PHASES-1:0]                                   refc_i,
    input  logic           [  PHASES-1:0]                                   ap_i,
    input  logic           [  PHASES-1:0]                                   short_burst_i,
    // verilator lint_off UNUSEDSIGNAL
    // A bank reads only the per-bank limits of the cycle.
    input  ddr3_lim_t      [  PHASES-1:0]                                   lim_i,
    input  ddr3_rank_lim_t [  PHASES-1:0]                                   rlim_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [DT_CNT_W-1:0]                                   act_cnt_o,
    output logic           [  PHASES-1:0]                                   open_o,
    output logic           [  PHASES-1:0][DT_BANK_CHECKS-1:0]               viol_o,
    output logic           [  PHASES-1:0][DT_BANK_CHECKS-1:0][DT_CNT_W-1:0] short_o
);

  typedef enum logic [1:0] {
    BANK_UNKNOWN = 2'd0,
    BANK_IDLE    = 2'd1,
    BANK_OPEN    = 2'd2,
    BANK_AUTO    = 2'd3
  } bank_state_e;

  localparam logic [DT_CNT_W-1:0] CountMax = '1;
  localparam logic [DT_CNT_W-1:0] CountStep = DT_CNT_W'(PHASES);

  bank_state_e                state_q;
  bank_state_e                state_d;
  logic                       auto_wr_q;  // the auto-precharge in progress came from a WRA
  logic                       auto_wr_d;
  logic                       wr_short_burst_q;  // burst term 2 (BC4 fixed) of the latest write
  logic                       wr_short_burst_d;
  logic        [DT_CNT_W-1:0] act_cnt_q;
  logic        [DT_CNT_W-1:0] act_cnt_d;
  logic        [DT_CNT_W-1:0] pre_cnt_q;
  logic        [DT_CNT_W-1:0] pre_cnt_d;
  logic        [DT_CNT_W-1:0] rd_cnt_q;
  logic        [DT_CNT_W-1:0] rd_cnt_d;
  logic        [DT_CNT_W-1:0] wr_cnt_q;
  logic        [DT_CNT_W-1:0] wr_cnt_d;

  // Counter after a cycle: the distance of its latest event to the next slot 0, else one cycle
  // older, saturating.
  function automatic logic [DT_CNT_W-1:0] next_count(logic [DT_CNT_W-1:0] count,
                                                     logic [PHASES-1:0] event_slots);
    logic [DT_CNT_W-1:0] next;
    next = (count > CountMax - CountStep) ? CountMax : count + CountStep;
    for (int slot = 0; slot < PHASES; slot++) begin
      if (event_slots[slot]) begin
        next = DT_CNT_W'(PHASES - slot);
      end
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State seen by each slot and the events of the cycle
  // ---------------------------------------------------------------------------------------------
  bank_state_e [  PHASES:0] state_at;
  logic        [  PHASES:0] auto_wr_at;
  logic        [  PHASES:0] wr_short_burst_at;
  logic        [PHASES-1:0] pre_event;

  always_comb begin
    bank_state_e state;
    logic        auto_wr;
    logic        wr_short_burst;
    state = state_q;
    auto_wr = auto_wr_q;
    wr_short_burst = wr_short_burst_q;
    for (int slot = 0; slot < PHASES; slot++) begin
      state_at[slot] = state;
      auto_wr_at[slot] = auto_wr;
      wr_short_burst_at[slot] = wr_short_burst;
      pre_event[slot] = pre_i[slot] && (state == BANK_OPEN);
      if (act_i[slot]) begin
        state = BANK_OPEN;
      end else if (rd_i[slot] || wr_i[slot]) begin
        if (ap_i[slot]) begin
          state   = BANK_AUTO;
          auto_wr = wr_i[slot];
        end else if (state == BANK_UNKNOWN) begin
          state = BANK_OPEN;
        end
      end else if (pre_i[slot]) begin
        // A PRE to an idle or auto-precharging bank is a NOP; an unknown bank is idle after it.
        if ((state == BANK_OPEN) || (state == BANK_UNKNOWN)) begin
          state = BANK_IDLE;
        end
      end else if (refc_i[slot]) begin
        state = BANK_IDLE;
      end
      // Only a WR's burst term counts here: READ to PRECHARGE is 4 nCK for BL8 and BC4 alike.
      if (wr_i[slot]) begin
        wr_short_burst = short_burst_i[slot];
      end
    end
    state_at[PHASES] = state;
    auto_wr_at[PHASES] = auto_wr;
    wr_short_burst_at[PHASES] = wr_short_burst;
  end

  always_comb begin
    if (dram_rst_i) begin
      state_d = BANK_IDLE;
      auto_wr_d = 1'b0;
      wr_short_burst_d = 1'b0;
      act_cnt_d = CountMax;
      pre_cnt_d = CountMax;
      rd_cnt_d = CountMax;
      wr_cnt_d = CountMax;
    end else begin
      state_d = state_at[PHASES];
      auto_wr_d = auto_wr_at[PHASES];
      wr_short_burst_d = wr_short_burst_at[PHASES];
      act_cnt_d = next_count(act_cnt_q, act_i);
      pre_cnt_d = next_count(pre_cnt_q, pre_event);
      rd_cnt_d = next_count(rd_cnt_q, rd_i);
      wr_cnt_d = next_count(wr_cnt_q, wr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BANK_UNKNOWN;
      auto_wr_q <= 1'b0;
      wr_short_burst_q <= 1'b0;
      act_cnt_q <= CountMax;
      pre_cnt_q <= CountMax;
      rd_cnt_q <= CountMax;
      wr_cnt_q <= CountMax;
    end else begin
      state_q <= state_d;
      auto_wr_q <= auto_wr_d;
      wr_short_burst_q <= wr_short_burst_d;
      act_cnt_q <= act_cnt_d;
      pre_cnt_q <= pre_cnt_d;
      rd_cnt_q <= rd_cnt_d;
      wr_cnt_q <= wr_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks of every slot
  // ---------------------------------------------------------------------------------------------
  ddr3_lims_t                     rp_lims;
  ddr3_lims_t                     ras_lims;
  ddr3_lims_t                     rtp_lims;
  ddr3_lims_t                     rda_lims;
  ddr3_lims_t [              1:0] wr_lims;
  ddr3_lims_t [              1:0] wra_lims;
  logic       [DT_MAX_PHASES-1:0] act_ev;
  logic       [DT_MAX_PHASES-1:0] pre_ev;
  logic       [DT_MAX_PHASES-1:0] rd_ev;
  logic       [DT_MAX_PHASES-1:0] wr_ev;

  always_comb begin
    rp_lims  = '0;
    ras_lims = '0;
    rtp_lims = '0;
    rda_lims = '0;
    wr_lims  = '0;
    wra_lims = '0;
    for (int slot = 0; slot < PHASES; slot++) begin
      rp_lims[slot]  = lim_i[slot].rp;
      ras_lims[slot] = lim_i[slot].ras;
      rtp_lims[slot] = rlim_i[slot].rtp;
      rda_lims[slot] = rlim_i[slot].rda;
      for (int chop = 0; chop < 2; chop++) begin
        wr_lims[chop][slot]  = rlim_i[slot].wr[chop];
        wra_lims[chop][slot] = rlim_i[slot].wra[chop];
      end
    end
    act_ev = DT_MAX_PHASES'(act_i);
    pre_ev = DT_MAX_PHASES'(pre_event);
    rd_ev  = DT_MAX_PHASES'(rd_i);
    wr_ev  = DT_MAX_PHASES'(wr_i);
  end

  always_comb begin
    for (int unsigned slot = 0; slot < PHASES; slot++) begin
      logic [DT_CNT_W:0] rp_chk;
      logic [DT_CNT_W:0] rda_chk;
      logic [DT_CNT_W:0] wra_chk;
      logic [DT_CNT_W:0] ras_chk;
      logic [DT_CNT_W:0] rtp_chk;
      logic [DT_CNT_W:0] wr_chk;
      logic              close_cmd;
      // tRP runs from the explicit precharge of an idle bank, or from the RDA or WRA whose
      // implied precharge is closing it: all three are compared, the state picks one.
      rp_chk  = ddr3_dist_check(pre_ev, slot, pre_cnt_q, rp_lims);
      rda_chk = ddr3_dist_check(rd_ev, slot, rd_cnt_q, rda_lims);
      wra_chk = ddr3_dist_check(wr_ev, slot, wr_cnt_q, wra_lims[wr_short_burst_at[slot]]);
      if ((state_at[slot] == BANK_AUTO) && auto_wr_at[slot]) begin
        rp_chk = wra_chk;
      end else if (state_at[slot] == BANK_AUTO) begin
        rp_chk = rda_chk;
      end
      ras_chk = ddr3_dist_check(act_ev, slot, act_cnt_q, ras_lims);
      rtp_chk = ddr3_dist_check(rd_ev, slot, rd_cnt_q, rtp_lims);
      wr_chk = ddr3_dist_check(wr_ev, slot, wr_cnt_q, wr_lims[wr_short_burst_at[slot]]);
      close_cmd = pre_i[slot] && (state_at[slot] == BANK_OPEN);

      open_o[slot] = (state_at[slot] == BANK_OPEN);
      viol_o[slot] = '0;
      short_o[slot] = '0;
      viol_o[slot][DB_ACT_OPEN] = act_i[slot] && (state_at[slot] == BANK_OPEN);
      viol_o[slot][DB_CMD_CLOSED] = (rd_i[slot] || wr_i[slot]) &&
          ((state_at[slot] == BANK_IDLE) || (state_at[slot] == BANK_AUTO));
      viol_o[slot][DB_TRP]        = (act_i[slot] || refc_i[slot]) &&
          ((state_at[slot] == BANK_IDLE) || (state_at[slot] == BANK_AUTO)) && rp_chk[DT_CNT_W];
      short_o[slot][DB_TRP] = rp_chk[DT_CNT_W-1:0];
      viol_o[slot][DB_TRAS] = close_cmd && ras_chk[DT_CNT_W];
      short_o[slot][DB_TRAS] = ras_chk[DT_CNT_W-1:0];
      viol_o[slot][DB_TRTP] = close_cmd && rtp_chk[DT_CNT_W];
      short_o[slot][DB_TRTP] = rtp_chk[DT_CNT_W-1:0];
      viol_o[slot][DB_TWR] = close_cmd && wr_chk[DT_CNT_W];
      short_o[slot][DB_TWR] = wr_chk[DT_CNT_W-1:0];
    end
  end

  assign act_cnt_o = act_cnt_q;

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
    // At most one command reaches a bank in a slot.
    a_one_cmd_per_slot :
    assert property ($onehot0({act_i[slot], rd_i[slot], wr_i[slot], pre_i[slot], refc_i[slot]}));
    // Timing faults need the command they are checked at.
    a_trp_needs_act_or_refc :
    assert property (viol_o[slot][DB_TRP] |-> (act_i[slot] || refc_i[slot]));
    a_tras_needs_pre :
    assert property ((viol_o[slot][DB_TRAS] || viol_o[slot][DB_TRTP] || viol_o[slot][DB_TWR])
                     |-> pre_i[slot]);
  end
  // A DRAM reset leaves the bank idle with every counter saturated.
  a_reset_idles :
  assert property (dram_rst_i |=> (state_q == BANK_IDLE) && (act_cnt_q == CountMax) &&
                   (pre_cnt_q == CountMax));
  // Counters move by one cycle or restart at an event.
  a_act_count :
  assert property (!dram_rst_i && (act_i == '0) && (act_cnt_q <= CountMax - CountStep) |=>
                   act_cnt_q == $past(
      act_cnt_q
  ) + CountStep);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
