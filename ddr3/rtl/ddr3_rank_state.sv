// ddr3_rank_state: per-rank state of stage E: elapsed-time counters since the last four ACTs, RD,
// WR, REF, MRS, ZQ and CKE change, the refresh debt with its tREFI clock, and the per-rank timing
// checks of every slot (tRRD, tFAW, tCCD, tWTR, read-to-write, tRFC, tMRD, tMOD, ZQ, tXP, tXS,
// tCKE, refresh owed).

module ddr3_rank_state
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          dram_rst_i,
    // Executed commands and CKE events of each slot on this rank.
    input  logic           [PHASES-1:0]                                   act_i,
    input  logic           [PHASES-1:0]                                   rd_i,
    input  logic           [PHASES-1:0]                                   wr_i,
    // Burst term 2: of a RD when it is chopped (BC4 fixed or on the fly), of a WR under BC4 fixed.
    input  logic           [PHASES-1:0]                                   short_burst_i,
    input  logic           [PHASES-1:0]                                   ref_i,
    input  logic           [PHASES-1:0]                                   mrs_i,
    input  logic           [PHASES-1:0]                                   zqcl_i,
    input  logic           [PHASES-1:0]                                   zqcs_i,
    input  logic           [PHASES-1:0]                                   bus_i,
    input  logic           [PHASES-1:0]                                   pde_i,
    input  logic           [PHASES-1:0]                                   cke_fall_i,
    input  logic           [PHASES-1:0]                                   cke_rise_i,
    input  logic           [PHASES-1:0]                                   srx_i,
    input  logic           [PHASES-1:0]                                   self_ref_i,
    // verilator lint_off UNUSEDSIGNAL
    // A rank reads only the per-rank limits of the cycle.
    input  ddr3_lim_t      [PHASES-1:0]                                   lim_i,
    input  ddr3_rank_lim_t [PHASES-1:0]                                   rlim_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [PHASES-1:0][DT_RANK_CHECKS-1:0]               viol_o,
    output logic           [PHASES-1:0][DT_RANK_CHECKS-1:0][DT_CNT_W-1:0] short_o
);

  localparam int unsigned FawDepth = 4;
  localparam logic [DT_CNT_W-1:0] CountMax = '1;
  localparam logic [DT_CNT_W-1:0] CountStep = DT_CNT_W'(PHASES);
  // Refresh debt: refreshes owed (positive) or pulled in (negative), kept in -8 .. 9. The
  // standard allows 8 postponed; the step from 8 to 9 is the ninth postponed refresh.
  localparam int unsigned DebtW = 5;
  localparam logic signed [DebtW-1:0] DebtMin = -5'sd8;
  localparam logic signed [DebtW-1:0] DebtLimit = 5'sd8;
  localparam logic signed [DebtW-1:0] DebtMax = 5'sd9;

  // Kind of the latest ZQ command, which selects its limit.
  typedef enum logic [1:0] {
    ZQ_INIT  = 2'd0,
    ZQ_OPER  = 2'd1,
    ZQ_SHORT = 2'd2
  } zq_kind_e;

  // Kind of the latest CKE change.
  typedef enum logic [1:0] {
    CKE_FELL = 2'd0,
    CKE_PDX  = 2'd1,
    CKE_SRX  = 2'd2
  } cke_kind_e;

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

  logic        [ FawDepth-1:0][DT_CNT_W-1:0] act_cnt_q;
  logic        [ FawDepth-1:0][DT_CNT_W-1:0] act_cnt_d;
  logic        [ DT_CNT_W-1:0]               rd_cnt_q;
  logic        [ DT_CNT_W-1:0]               rd_cnt_d;
  logic                                      rd_short_burst_q;  // the latest RD was chopped
  logic                                      rd_short_burst_d;
  logic        [ DT_CNT_W-1:0]               wr_cnt_q;
  logic        [ DT_CNT_W-1:0]               wr_cnt_d;
  logic                                      wr_short_burst_q;  // the latest WR under BC4 fixed
  logic                                      wr_short_burst_d;
  logic        [ DT_CNT_W-1:0]               ref_cnt_q;
  logic        [ DT_CNT_W-1:0]               ref_cnt_d;
  logic        [ DT_CNT_W-1:0]               mrs_cnt_q;
  logic        [ DT_CNT_W-1:0]               mrs_cnt_d;
  logic        [ DT_CNT_W-1:0]               zq_cnt_q;
  logic        [ DT_CNT_W-1:0]               zq_cnt_d;
  zq_kind_e                                  zq_kind_q;
  zq_kind_e                                  zq_kind_d;
  logic                                      zq_pending_q;  // ZQ initialisation still to come
  logic                                      zq_pending_d;
  logic        [ DT_CNT_W-1:0]               cke_cnt_q;
  logic        [ DT_CNT_W-1:0]               cke_cnt_d;
  cke_kind_e                                 cke_kind_q;
  cke_kind_e                                 cke_kind_d;
  logic                                      armed_q;  // refresh debt counting
  logic                                      armed_d;
  logic signed [    DebtW-1:0]               debt_q;
  logic signed [    DebtW-1:0]               debt_d;
  logic                                      debt_limit_q;  // debt_q == 8
  logic                                      debt_limit_d;
  logic                                      debt_max_q;  // debt_q == 9
  logic                                      debt_max_d;
  logic        [DT_REFI_W-1:0]               refi_left_q;  // counted nCK to the next tick
  logic        [DT_REFI_W-1:0]               refi_left_d;
  logic        [   PHASES-1:0]               refi_near_q;  // bit k-1: refi_left_q == k
  logic        [   PHASES-1:0]               refi_near_d;

  // ---------------------------------------------------------------------------------------------
  // Per-slot view of the latest events' attributes
  // ---------------------------------------------------------------------------------------------
  logic        [     PHASES:0]               rd_short_burst_at;
  logic        [     PHASES:0]               wr_short_burst_at;
  zq_kind_e    [     PHASES:0]               zq_kind_at;
  logic        [     PHASES:0]               zq_pending_at;
  cke_kind_e   [     PHASES:0]               cke_kind_at;
  logic        [   PHASES-1:0]               zq_event;
  logic        [   PHASES-1:0]               cke_event;
  logic        [   PHASES-1:0]               refi_arm;  // the event that arms the debt
  logic        [   PHASES-1:0]               refi_tick;  // tREFI of counted nCK elapsed
  logic        [   PHASES-1:0]               refi_owed;  // the ninth postponed refresh

  always_comb begin
    logic      rd_short_burst;
    logic      wr_short_burst;
    zq_kind_e  zq_kind;
    logic      zq_pending;
    cke_kind_e cke_kind;
    rd_short_burst = rd_short_burst_q;
    wr_short_burst = wr_short_burst_q;
    zq_kind        = zq_kind_q;
    zq_pending     = zq_pending_q;
    cke_kind       = cke_kind_q;
    for (int slot = 0; slot < PHASES; slot++) begin
      rd_short_burst_at[slot] = rd_short_burst;
      wr_short_burst_at[slot] = wr_short_burst;
      zq_kind_at[slot]        = zq_kind;
      zq_pending_at[slot]     = zq_pending;
      cke_kind_at[slot]       = cke_kind;
      if (rd_i[slot]) begin
        rd_short_burst = short_burst_i[slot];
      end
      if (wr_i[slot]) begin
        wr_short_burst = short_burst_i[slot];
      end
      if (zqcl_i[slot]) begin
        zq_kind    = zq_pending ? ZQ_INIT : ZQ_OPER;
        zq_pending = 1'b0;
      end else if (zqcs_i[slot]) begin
        zq_kind = ZQ_SHORT;
      end
      if (cke_fall_i[slot]) begin
        cke_kind = CKE_FELL;
      end else if (cke_rise_i[slot]) begin
        cke_kind = srx_i[slot] ? CKE_SRX : CKE_PDX;
      end
      zq_event[slot]  = zqcl_i[slot] || zqcs_i[slot];
      cke_event[slot] = cke_fall_i[slot] || cke_rise_i[slot];
    end
    rd_short_burst_at[PHASES] = rd_short_burst;
    wr_short_burst_at[PHASES] = wr_short_burst;
    zq_kind_at[PHASES]        = zq_kind;
    zq_pending_at[PHASES]     = zq_pending;
    cke_kind_at[PHASES]       = cke_kind;
  end

  // ---------------------------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic        [DT_CNT_W-1:0] fresh     [FawDepth];
    int unsigned                fresh_num;
    fresh_num = 0;
    for (int idx = 0; idx < FawDepth; idx++) begin
      fresh[idx] = '0;
    end
    // This cycle's ACTs, newest first, then the older ones one cycle older.
    for (int slot = PHASES - 1; slot >= 0; slot--) begin
      if (act_i[slot] && (fresh_num < FawDepth)) begin
        fresh[fresh_num] = DT_CNT_W'(PHASES - slot);
        fresh_num        = fresh_num + 1;
      end
    end
    for (int idx = 0; idx < FawDepth; idx++) begin
      if (idx < fresh_num) begin
        act_cnt_d[idx] = fresh[idx];
      end else begin
        act_cnt_d[idx] = next_count(act_cnt_q[idx-fresh_num], '0);
      end
    end

    rd_cnt_d         = next_count(rd_cnt_q, rd_i);
    rd_short_burst_d = rd_short_burst_at[PHASES];
    wr_cnt_d         = next_count(wr_cnt_q, wr_i);
    wr_short_burst_d = wr_short_burst_at[PHASES];
    ref_cnt_d        = next_count(ref_cnt_q, ref_i);
    mrs_cnt_d        = next_count(mrs_cnt_q, mrs_i);
    zq_cnt_d         = next_count(zq_cnt_q, zq_event);
    zq_kind_d        = zq_kind_at[PHASES];
    zq_pending_d     = zq_pending_at[PHASES];
    cke_cnt_d        = next_count(cke_cnt_q, cke_event);
    cke_kind_d       = cke_kind_at[PHASES];

    if (dram_rst_i) begin
      act_cnt_d        = {FawDepth{CountMax}};
      rd_cnt_d         = CountMax;
      rd_short_burst_d = 1'b0;
      wr_cnt_d         = CountMax;
      wr_short_burst_d = 1'b0;
      ref_cnt_d        = CountMax;
      mrs_cnt_d        = CountMax;
      zq_cnt_d         = CountMax;
      zq_kind_d        = ZQ_OPER;
      zq_pending_d     = 1'b1;
      cke_cnt_d        = CountMax;
      cke_kind_d       = CKE_FELL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_cnt_q        <= {FawDepth{CountMax}};
      rd_cnt_q         <= CountMax;
      rd_short_burst_q <= 1'b0;
      wr_cnt_q         <= CountMax;
      wr_short_burst_q <= 1'b0;
      ref_cnt_q        <= CountMax;
      mrs_cnt_q        <= CountMax;
      zq_cnt_q         <= CountMax;
      zq_kind_q        <= ZQ_OPER;
      zq_pending_q     <= 1'b0;
      cke_cnt_q        <= CountMax;
      cke_kind_q       <= CKE_FELL;
    end else begin
      act_cnt_q        <= act_cnt_d;
      rd_cnt_q         <= rd_cnt_d;
      rd_short_burst_q <= rd_short_burst_d;
      wr_cnt_q         <= wr_cnt_d;
      wr_short_burst_q <= wr_short_burst_d;
      ref_cnt_q        <= ref_cnt_d;
      mrs_cnt_q        <= mrs_cnt_d;
      zq_cnt_q         <= zq_cnt_d;
      zq_kind_q        <= zq_kind_d;
      zq_pending_q     <= zq_pending_d;
      cke_cnt_q        <= cke_cnt_d;
      cke_kind_q       <= cke_kind_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refresh debt. The tREFI clock counts nCK outside self-refresh from the arming event and
  // ticks every tREFI of them; each tick makes one more refresh due and each REF pays one, so
  // the debt counts postponed (and pulled-in) refreshes as the standard defines them. The flags
  // of the clock and of the debt are precomputed for the next cycle, so that a slot's tick and
  // fault are a few gates on flops.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic                        armed;
    logic signed [    DebtW-1:0] debt;
    int unsigned                 counted;
    int unsigned                 refs_before;
    int unsigned                 counted_after;
    logic                        restart;
    logic        [DT_REFI_W-1:0] restart_left;
    armed         = armed_q;
    debt          = debt_q;
    counted       = 0;
    refs_before   = 0;
    counted_after = 0;
    restart       = 1'b0;
    restart_left  = refi_left_q;
    for (int slot = 0; slot < PHASES; slot++) begin
      // The first REF, SRX or ACT after a reset arms the debt; an ACT is no refresh and an
      // armed rank's ACT changes nothing.
      refi_arm[slot]  = !armed && (ref_i[slot] || srx_i[slot] || act_i[slot]);
      // A tick needs the clock running since the cycle began: an arming slot is tREFI from
      // the next tick, more than the rest of its cycle.
      refi_tick[slot] = 1'b0;
      if (armed_q && !self_ref_i[slot]) begin
        // The tick falls on the counted slot that is the refi_left_q-th of the cycle.
        for (int near = 0; near < PHASES; near++) begin
          if (counted == near) begin
            refi_tick[slot] = refi_near_q[near];
          end
        end
        counted = counted + 1;
      end
      // The ninth postponed refresh: a tick no REF in its slot pays while the debt, after the
      // REFs of the slots before it, is 8.
      refi_owed[slot] = refi_tick[slot] && !ref_i[slot] &&
          (((refs_before == 0) && debt_limit_q) || ((refs_before == 1) && debt_max_q));
      // The clock restarts at a tick or at the arming slot: tREFI less the counted slots left
      // in the cycle.
      if (refi_tick[slot] || refi_arm[slot]) begin
        counted_after = 0;
        for (int later = slot + 1; later < PHASES; later++) begin
          if (!self_ref_i[later]) begin
            counted_after = counted_after + 1;
          end
        end
        restart      = 1'b1;
        restart_left = lim_i[0].refi - DT_REFI_W'(counted_after);
      end
      // A tick and a REF in one slot cancel; the arming REF starts the schedule at debt 0.
      if (armed && !refi_arm[slot]) begin
        if (refi_tick[slot] && !ref_i[slot]) begin
          debt = (debt == DebtMax) ? DebtMax : debt + 5'sd1;
        end else if (ref_i[slot] && !refi_tick[slot]) begin
          debt = (debt == DebtMin) ? DebtMin : debt - 5'sd1;
        end
      end
      if (ref_i[slot]) begin
        refs_before = refs_before + 1;
      end
      if (refi_arm[slot]) begin
        armed = 1'b1;
      end
    end

    armed_d = armed;
    debt_d  = debt;
    if (restart) begin
      refi_left_d = restart_left;
    end else if (armed_q) begin
      refi_left_d = refi_left_q - DT_REFI_W'(counted);
    end else begin
      refi_left_d = refi_left_q;
    end
    if (dram_rst_i) begin
      armed_d = 1'b0;
      debt_d  = '0;
    end
    debt_limit_d = (debt_d == DebtLimit);
    debt_max_d   = (debt_d == DebtMax);
    for (int near = 0; near < PHASES; near++) begin
      refi_near_d[near] = (refi_left_d == DT_REFI_W'(near + 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      debt_q       <= '0;
      debt_limit_q <= 1'b0;
      debt_max_q   <= 1'b0;
      refi_left_q  <= '0;
      refi_near_q  <= '0;
    end else begin
      armed_q      <= armed_d;
      debt_q       <= debt_d;
      debt_limit_q <= debt_limit_d;
      debt_max_q   <= debt_max_d;
      refi_left_q  <= refi_left_d;
      refi_near_q  <= refi_near_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks of every slot
  // ---------------------------------------------------------------------------------------------
  ddr3_lims_t                     rrd_lims;
  ddr3_lims_t                     faw_lims;
  ddr3_lims_t                     ccd_lims;
  ddr3_lims_t [              1:0] wtr_lims;
  ddr3_lims_t [              1:0] rtw_lims;
  ddr3_lims_t                     rfc_lims;
  ddr3_lims_t                     mrd_lims;
  ddr3_lims_t                     mod_lims;
  ddr3_lims_t                     zqinit_lims;
  ddr3_lims_t                     zqoper_lims;
  ddr3_lims_t                     zqcs_lims;
  ddr3_lims_t                     xp_lims;
  ddr3_lims_t                     xs_lims;
  ddr3_lims_t                     xsdll_lims;
  ddr3_lims_t                     cke_lims;
  ddr3_lims_t                     ckesr_lims;
  logic       [DT_MAX_PHASES-1:0] act_ev;
  logic       [DT_MAX_PHASES-1:0] rd_ev;
  logic       [DT_MAX_PHASES-1:0] wr_ev;
  logic       [DT_MAX_PHASES-1:0] ref_ev;
  logic       [DT_MAX_PHASES-1:0] mrs_ev;
  logic       [DT_MAX_PHASES-1:0] zq_ev;
  logic       [DT_MAX_PHASES-1:0] cke_ev;

  always_comb begin
    rrd_lims    = '0;
    faw_lims    = '0;
    ccd_lims    = '0;
    wtr_lims    = '0;
    rtw_lims    = '0;
    rfc_lims    = '0;
    mrd_lims    = '0;
    mod_lims    = '0;
    zqinit_lims = '0;
    zqoper_lims = '0;
    zqcs_lims   = '0;
    xp_lims     = '0;
    xs_lims     = '0;
    xsdll_lims  = '0;
    cke_lims    = '0;
    ckesr_lims  = '0;
    for (int slot = 0; slot < PHASES; slot++) begin
      rrd_lims[slot]    = lim_i[slot].rrd;
      faw_lims[slot]    = lim_i[slot].faw;
      ccd_lims[slot]    = lim_i[slot].ccd;
      rfc_lims[slot]    = lim_i[slot].rfc;
      mrd_lims[slot]    = lim_i[slot].mrd;
      mod_lims[slot]    = lim_i[slot].mod;
      zqinit_lims[slot] = lim_i[slot].zqinit;
      zqoper_lims[slot] = lim_i[slot].zqoper;
      zqcs_lims[slot]   = lim_i[slot].zqcs;
      xp_lims[slot]     = lim_i[slot].xp;
      xs_lims[slot]     = lim_i[slot].xs;
      xsdll_lims[slot]  = lim_i[slot].xsdll;
      cke_lims[slot]    = lim_i[slot].cke;
      ckesr_lims[slot]  = lim_i[slot].ckesr;
      for (int chop = 0; chop < 2; chop++) begin
        wtr_lims[chop][slot] = rlim_i[slot].wtr[chop];
        rtw_lims[chop][slot] = rlim_i[slot].rtw[chop];
      end
    end
    act_ev = DT_MAX_PHASES'(act_i);
    rd_ev  = DT_MAX_PHASES'(rd_i);
    wr_ev  = DT_MAX_PHASES'(wr_i);
    ref_ev = DT_MAX_PHASES'(ref_i);
    mrs_ev = DT_MAX_PHASES'(mrs_i);
    zq_ev  = DT_MAX_PHASES'(zq_event);
    cke_ev = DT_MAX_PHASES'(cke_event);
  end

  always_comb begin
    for (int unsigned slot = 0; slot < PHASES; slot++) begin
      logic        [  DT_CNT_W:0] chk;
      logic        [DT_CNT_W-1:0] faw_cnt;
      ddr3_lims_t                 sel_lims;
      int unsigned                act_before;

      viol_o[slot] = '0;
      short_o[slot] = '0;

      chk = ddr3_dist_check(act_ev, slot, act_cnt_q[0], rrd_lims);
      viol_o[slot][DR_TRRD] = act_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TRRD] = chk[DT_CNT_W-1:0];

      // The fourth ACT before this one: ACTs earlier in this cycle push it into the counters
      // (at most three of them, so it is never in this cycle).
      act_before = 0;
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (act_i[earlier]) begin
          act_before = act_before + 1;
        end
      end
      faw_cnt = act_cnt_q[FawDepth-1];
      for (int unsigned idx = 0; idx < FawDepth; idx++) begin
        if (act_before == FawDepth - 1 - idx) begin
          faw_cnt = act_cnt_q[idx];
        end
      end
      chk = ddr3_dist_check('0, slot, faw_cnt, faw_lims);
      viol_o[slot][DR_TFAW] = act_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TFAW] = chk[DT_CNT_W-1:0];

      if (rd_i[slot]) begin
        chk = ddr3_dist_check(rd_ev, slot, rd_cnt_q, ccd_lims);
      end else begin
        chk = ddr3_dist_check(wr_ev, slot, wr_cnt_q, ccd_lims);
      end
      viol_o[slot][DR_TCCD] = (rd_i[slot] || wr_i[slot]) && chk[DT_CNT_W];
      short_o[slot][DR_TCCD] = chk[DT_CNT_W-1:0];

      chk = ddr3_dist_check(wr_ev, slot, wr_cnt_q, wtr_lims[wr_short_burst_at[slot]]);
      viol_o[slot][DR_TWTR] = rd_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TWTR] = chk[DT_CNT_W-1:0];

      // READ to WRITE takes the latest RD's own chop: a RD chopped on the fly ends its data two
      // clocks sooner, as under BC4 fixed.
      chk = ddr3_dist_check(rd_ev, slot, rd_cnt_q, rtw_lims[rd_short_burst_at[slot]]);
      viol_o[slot][DR_TRTW] = wr_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TRTW] = chk[DT_CNT_W-1:0];

      chk = ddr3_dist_check(ref_ev, slot, ref_cnt_q, rfc_lims);
      viol_o[slot][DR_TRFC] = bus_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TRFC] = chk[DT_CNT_W-1:0];

      // tMRD for the next MRS, tMOD for every other command: one compare.
      chk = ddr3_dist_check(mrs_ev, slot, mrs_cnt_q, mrs_i[slot] ? mrd_lims : mod_lims);
      viol_o[slot][DR_TMRD] = mrs_i[slot] && chk[DT_CNT_W];
      short_o[slot][DR_TMRD] = chk[DT_CNT_W-1:0];
      viol_o[slot][DR_TMOD] = ((bus_i[slot] && !mrs_i[slot]) || pde_i[slot]) && chk[DT_CNT_W];
      short_o[slot][DR_TMOD] = chk[DT_CNT_W-1:0];

      case (zq_kind_at[slot])
        ZQ_INIT:  sel_lims = zqinit_lims;
        ZQ_SHORT: sel_lims = zqcs_lims;
        default:  sel_lims = zqoper_lims;
      endcase
      chk = ddr3_dist_check(zq_ev, slot, zq_cnt_q, sel_lims);
      viol_o[slot][DR_TZQ] = (bus_i[slot] || pde_i[slot]) && chk[DT_CNT_W];
      short_o[slot][DR_TZQ] = chk[DT_CNT_W-1:0];

      // Exit to the next command: tXP after a power-down exit; after a self-refresh exit tXSDLL
      // for reads, which need the DLL locked again, and tXS for every other command.
      if (cke_kind_at[slot] == CKE_PDX) begin
        sel_lims = xp_lims;
      end else if (rd_i[slot]) begin
        sel_lims = xsdll_lims;
      end else begin
        sel_lims = xs_lims;
      end
      chk = ddr3_dist_check(cke_ev, slot, cke_cnt_q, sel_lims);
      viol_o[slot][DR_TXP] = bus_i[slot] && (cke_kind_at[slot] == CKE_PDX) && chk[DT_CNT_W];
      short_o[slot][DR_TXP] = chk[DT_CNT_W-1:0];
      viol_o[slot][DR_TXS] = bus_i[slot] && (cke_kind_at[slot] == CKE_SRX) && chk[DT_CNT_W];
      short_o[slot][DR_TXS] = chk[DT_CNT_W-1:0];

      // Minimum CKE pulse: tCKESR low in self-refresh, tCKE otherwise.
      chk = ddr3_dist_check(cke_ev, slot, cke_cnt_q,
                            (cke_rise_i[slot] && srx_i[slot]) ? ckesr_lims : cke_lims);
      viol_o[slot][DR_TCKE] = (cke_fall_i[slot] || cke_rise_i[slot]) && chk[DT_CNT_W];
      short_o[slot][DR_TCKE] = chk[DT_CNT_W-1:0];

      viol_o[slot][DR_REFRESH_OWED] = refi_owed[slot];
    end
  end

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

  // The ACT history is ordered newest first.
  for (genvar idx = 1; idx < FawDepth; idx++) begin : gen_faw_order
    a_faw_ordered :
    assert property (act_cnt_q[idx-1] <= act_cnt_q[idx]);
  end
  for (genvar slot = 0; slot < PHASES; slot++) begin : gen_slot_asserts
    // A CKE edge is a fall or a rise, and a self-refresh exit is a rise.
    a_cke_one_edge :
    assert property (!(cke_fall_i[slot] && cke_rise_i[slot]));
    a_srx_is_rise :
    assert property (srx_i[slot] |-> cke_rise_i[slot]);
    // Timing faults of column commands need the column command.
    a_twtr_needs_rd :
    assert property (viol_o[slot][DR_TWTR] |-> rd_i[slot]);
    a_trtw_needs_wr :
    assert property (viol_o[slot][DR_TRTW] |-> wr_i[slot]);
  end
  // A DRAM reset disarms the refresh debt and leaves the ZQ initialisation pending.
  a_reset_disarms :
  assert property (dram_rst_i |=> !armed_q && (debt_q == '0) && zq_pending_q);
  // Any executed ACT, REF or SRX leaves the debt armed.
  a_act_arms :
  assert property (!dram_rst_i && ((act_i | ref_i | srx_i) != '0) |=> armed_q);
  // The debt stays in its range, and the precomputed flags match the values they stand for.
  a_debt_range :
  assert property ((debt_q >= DebtMin) && (debt_q <= DebtMax));
  a_debt_flags :
  assert property ((debt_limit_q == (debt_q == DebtLimit)) && (debt_max_q == (debt_q == DebtMax)));
  for (genvar near = 0; near < PHASES; near++) begin : gen_near_asserts
    a_refi_near_flag :
    assert property (refi_near_q[near] == (refi_left_q == DT_REFI_W'(near + 1)));
  end
  // A running clock always has a tick ahead, and a DFI cycle holds at most one tick.
  a_refi_left_nonzero :
  assert property (armed_q |-> (refi_left_q != '0));
  a_one_tick :
  assert property ($onehot0(refi_tick));
  // A disarmed rank has no debt and raises nothing; the fault is the debt's step from 8 to 9.
  a_disarmed_quiet :
  assert property (!armed_q |-> (debt_q == '0) && (refi_owed == '0));
  a_owed_steps_debt :
  assert property (!dram_rst_i && (refi_owed != '0) && (ref_i == '0) |=> debt_max_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
