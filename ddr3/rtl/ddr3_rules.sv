// ddr3_rules: stage E of the DDR3 checker. Splits every decoded slot into the commands each rank
// executes, runs the per-bank and per-rank state and checks, and gives the enabled fault vector
// and the first enabled violation of the cycle (lowest slot, then rank, then code).

module ddr3_rules
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned RANKS  = DT_RANKS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  ddr3_cmd_t  [       PHASES-1:0] cmd_i,
    // verilator lint_off UNUSEDSIGNAL
    // The tracked mode itself is for observation; the rules read its limits.
    input  ddr3_mode_t                     mode_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [DT_NUM_FAULTS-1:0] fault_o,
    output ddr3_viol_t                     viol_o
);

  if ((RANKS < 1) || (RANKS > DT_MAX_RANKS)) begin : gen_bad_ranks
    $fatal(1, "ddr3_rules: RANKS must be 1 to 4");
  end
  if ((PHASES != 1) && (PHASES != 2) && (PHASES != 4)) begin : gen_bad_phases
    $fatal(1, "ddr3_rules: PHASES must be 1, 2 or 4");
  end

  localparam int unsigned Groups = PHASES * RANKS;  // (slot, rank) pairs, slot-major

  // ---------------------------------------------------------------------------------------------
  // What each rank executes in each slot
  // ---------------------------------------------------------------------------------------------
  logic [RANKS-1:0][PHASES-1:0] act;
  logic [RANKS-1:0][PHASES-1:0] rd;
  logic [RANKS-1:0][PHASES-1:0] wr;
  logic [RANKS-1:0][PHASES-1:0] pre_one;
  logic [RANKS-1:0][PHASES-1:0] pre_all;
  logic [RANKS-1:0][PHASES-1:0] ref_stay;
  logic [RANKS-1:0][PHASES-1:0] mrs;
  logic [RANKS-1:0][PHASES-1:0] zqcl;
  logic [RANKS-1:0][PHASES-1:0] zqcs;
  logic [RANKS-1:0][PHASES-1:0] refc;
  logic [RANKS-1:0][PHASES-1:0] bus;
  logic [RANKS-1:0][PHASES-1:0] pde;
  logic [RANKS-1:0][PHASES-1:0] cke_fall;
  logic [RANKS-1:0][PHASES-1:0] cke_rise;
  logic [RANKS-1:0][PHASES-1:0] srx;
  logic [RANKS-1:0][PHASES-1:0] self_ref;
  logic [RANKS-1:0][PHASES-1:0] cke_low;
  logic [RANKS-1:0][PHASES-1:0] reserved;
  logic [RANKS-1:0][PHASES-1:0] ap;
  logic [RANKS-1:0][PHASES-1:0] short_burst;

  // Decoded in D (the mode unit), so that every check starts from flops.
  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      for (int slot = 0; slot < PHASES; slot++) begin
        act[rank][slot] = mode_i.exec.act[rank][slot];
        rd[rank][slot] = mode_i.exec.rd[rank][slot];
        wr[rank][slot] = mode_i.exec.wr[rank][slot];
        pre_one[rank][slot] = mode_i.exec.pre_one[rank][slot];
        pre_all[rank][slot] = mode_i.exec.pre_all[rank][slot];
        ref_stay[rank][slot] = mode_i.exec.ref_stay[rank][slot];
        mrs[rank][slot] = mode_i.exec.mrs[rank][slot];
        zqcl[rank][slot] = mode_i.exec.zqcl[rank][slot];
        zqcs[rank][slot] = mode_i.exec.zqcs[rank][slot];
        refc[rank][slot] = mode_i.exec.refc[rank][slot];
        bus[rank][slot] = mode_i.exec.bus[rank][slot];
        pde[rank][slot] = mode_i.exec.pde[rank][slot];
        cke_fall[rank][slot] = mode_i.exec.cke_fall[rank][slot];
        cke_rise[rank][slot] = mode_i.exec.cke_rise[rank][slot];
        srx[rank][slot] = mode_i.exec.srx[rank][slot];
        self_ref[rank][slot] = mode_i.exec.self_ref[rank][slot];
        cke_low[rank][slot] = mode_i.exec.cke_low[rank][slot];
        reserved[rank][slot] = mode_i.exec.reserved[rank][slot];
        ap[rank][slot] = mode_i.exec.ap[slot];
        short_burst[rank][slot] = mode_i.exec.short_burst[rank][slot];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-bank and per-rank state
  // ---------------------------------------------------------------------------------------------
  logic [RANKS-1:0][DT_BANKS-1:0][DT_CNT_W-1:0] bank_act_cnt;
  logic [RANKS-1:0][DT_BANKS-1:0][PHASES-1:0] bank_open;
  logic [RANKS-1:0][DT_BANKS-1:0][PHASES-1:0][DT_BANK_CHECKS-1:0] bank_viol;
  logic [RANKS-1:0][DT_BANKS-1:0][PHASES-1:0][DT_BANK_CHECKS-1:0][DT_CNT_W-1:0] bank_short;
  logic [RANKS-1:0][PHASES-1:0][DT_RANK_CHECKS-1:0] rank_viol;
  logic [RANKS-1:0][PHASES-1:0][DT_RANK_CHECKS-1:0][DT_CNT_W-1:0] rank_short;

  for (genvar rank = 0; rank < RANKS; rank++) begin : gen_rank
    ddr3_rank_lim_t [PHASES-1:0] rank_lim;
    for (genvar slot = 0; slot < PHASES; slot++) begin : gen_lim
      assign rank_lim[slot] = mode_i.rank_lim[slot][rank];
    end

    for (genvar bank = 0; bank < DT_BANKS; bank++) begin : gen_bank
      logic [PHASES-1:0] bank_act;
      logic [PHASES-1:0] bank_rd;
      logic [PHASES-1:0] bank_wr;
      logic [PHASES-1:0] bank_pre;
      always_comb begin
        for (int slot = 0; slot < PHASES; slot++) begin
          logic hit;
          hit            = mode_i.exec.bank_hit[slot][bank];
          bank_act[slot] = act[rank][slot] && hit;
          bank_rd[slot]  = rd[rank][slot] && hit;
          bank_wr[slot]  = wr[rank][slot] && hit;
          bank_pre[slot] = (pre_one[rank][slot] && hit) || pre_all[rank][slot];
        end
      end

      ddr3_bank_state #(
          .PHASES(PHASES)
      ) u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .dram_rst_i   (mode_i.dram_rst),
          .act_i        (bank_act),
          .rd_i         (bank_rd),
          .wr_i         (bank_wr),
          .pre_i        (bank_pre),
          .refc_i       (refc[rank]),
          .ap_i         (ap[rank]),
          .short_burst_i(short_burst[rank]),
          .lim_i        (mode_i.lim[PHASES-1:0]),
          .rlim_i       (rank_lim),
          .act_cnt_o    (bank_act_cnt[rank][bank]),
          .open_o       (bank_open[rank][bank]),
          .viol_o       (bank_viol[rank][bank]),
          .short_o      (bank_short[rank][bank])
      );
    end

    ddr3_rank_state #(
        .PHASES(PHASES)
    ) u_rank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dram_rst_i   (mode_i.dram_rst),
        .act_i        (act[rank]),
        .rd_i         (rd[rank]),
        .wr_i         (wr[rank]),
        .short_burst_i(short_burst[rank]),
        .ref_i        (ref_stay[rank]),
        .mrs_i        (mrs[rank]),
        .zqcl_i       (zqcl[rank]),
        .zqcs_i       (zqcs[rank]),
        .bus_i        (bus[rank]),
        .pde_i        (pde[rank]),
        .cke_fall_i   (cke_fall[rank]),
        .cke_rise_i   (cke_rise[rank]),
        .srx_i        (srx[rank]),
        .self_ref_i   (self_ref[rank]),
        .lim_i        (mode_i.lim[PHASES-1:0]),
        .rlim_i       (rank_lim),
        .viol_o       (rank_viol[rank]),
        .short_o      (rank_short[rank])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // tRCD and tRC concern only the addressed bank: its ACT counter, or an ACT to the same bank
  // earlier in this cycle.
  // ---------------------------------------------------------------------------------------------
  logic [RANKS-1:0][PHASES-1:0]               rcd_viol;
  logic [RANKS-1:0][PHASES-1:0][DT_CNT_W-1:0] rcd_short;
  logic [RANKS-1:0][PHASES-1:0]               rc_viol;
  logic [RANKS-1:0][PHASES-1:0][DT_CNT_W-1:0] rc_short;

  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      ddr3_lims_t rcd_lims;
      ddr3_lims_t rc_lims;
      rcd_lims = '0;
      rc_lims  = '0;
      for (int slot = 0; slot < PHASES; slot++) begin
        rcd_lims[slot] = mode_i.rank_lim[slot][rank].rcd;
        rc_lims[slot]  = mode_i.lim[slot].rc;
      end
      for (int unsigned slot = 0; slot < PHASES; slot++) begin
        logic [DT_MAX_PHASES-1:0] same_bank_act;
        logic [     DT_CNT_W-1:0] act_cnt;
        logic [       DT_CNT_W:0] chk;
        same_bank_act = '0;
        for (int unsigned earlier = 0; earlier < slot; earlier++) begin
          same_bank_act[earlier] = act[rank][earlier] && mode_i.exec.same_bank[slot][earlier];
        end
        act_cnt = '0;
        for (int bank = 0; bank < DT_BANKS; bank++) begin
          act_cnt = act_cnt | ({DT_CNT_W{mode_i.exec.bank_hit[slot][bank]}} &
                               bank_act_cnt[rank][bank]);
        end
        chk                   = ddr3_dist_check(same_bank_act, slot, act_cnt, rcd_lims);
        rcd_viol[rank][slot]  = (rd[rank][slot] || wr[rank][slot]) && chk[DT_CNT_W];
        rcd_short[rank][slot] = chk[DT_CNT_W-1:0];
        chk                   = ddr3_dist_check(same_bank_act, slot, act_cnt, rc_lims);
        rc_viol[rank][slot]   = act[rank][slot] && chk[DT_CNT_W];
        rc_short[rank][slot]  = chk[DT_CNT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Faults of every (slot, rank): bank checks ORed over banks, the lowest bank's shortfall
  // ---------------------------------------------------------------------------------------------
  logic [Groups-1:0][DT_NUM_FAULTS-1:0]               group_fault;
  logic [Groups-1:0][DT_NUM_FAULTS-1:0][DT_CNT_W-1:0] group_short;

  // Position of each bank check in the fault vector.
  function automatic int unsigned bank_code(int unsigned check);
    case (check)
      DB_ACT_OPEN: return DF_ACT_OPEN;
      DB_CMD_CLOSED: return DF_CMD_CLOSED;
      DB_TRP: return DF_TRP;
      DB_TRAS: return DF_TRAS;
      DB_TRTP: return DF_TRTP;
      default: return DF_TWR;
    endcase
  endfunction

  // Position of each rank check in the fault vector.
  function automatic int unsigned rank_code(int unsigned check);
    case (check)
      DR_TRRD: return DF_TRRD;
      DR_TFAW: return DF_TFAW;
      DR_TCCD: return DF_TCCD;
      DR_TWTR: return DF_TWTR;
      DR_TRTW: return DF_TRTW;
      DR_TRFC: return DF_TRFC;
      DR_TMRD: return DF_TMRD;
      DR_TMOD: return DF_TMOD;
      DR_TZQ:  return DF_TZQ;
      DR_TXP:  return DF_TXP;
      DR_TXS:  return DF_TXS;
      DR_TCKE: return DF_TCKE;
      default: return DF_REFRESH_OWED;
    endcase
  endfunction

  always_comb begin
    for (int slot = 0; slot < PHASES; slot++) begin
      for (int rank = 0; rank < RANKS; rank++) begin
        int unsigned                     group;
        logic        [DT_NUM_FAULTS-1:0] raw;
        logic                            any_open;
        group = slot * RANKS + rank;
        raw = '0;
        group_short[group] = '0;
        any_open = 1'b0;
        for (int bank = 0; bank < DT_BANKS; bank++) begin
          any_open = any_open || bank_open[rank][bank][slot];
        end
        for (int check = 0; check < DT_BANK_CHECKS; check++) begin
          logic found;
          found = 1'b0;
          for (int bank = 0; bank < DT_BANKS; bank++) begin
            if (bank_viol[rank][bank][slot][check] && !found) begin
              found = 1'b1;
              group_short[group][bank_code(check)] = bank_short[rank][bank][slot][check];
            end
          end
          raw[bank_code(check)] = found;
        end
        for (int check = 0; check < DT_RANK_CHECKS; check++) begin
          raw[rank_code(check)]                = rank_viol[rank][slot][check];
          group_short[group][rank_code(check)] = rank_short[rank][slot][check];
        end
        raw[DF_TRCD]                        = rcd_viol[rank][slot];
        group_short[group][DF_TRCD]         = rcd_short[rank][slot];
        raw[DF_TRC]                         = rc_viol[rank][slot];
        group_short[group][DF_TRC]          = rc_short[rank][slot];
        raw[DF_NOT_IDLE]                    = refc[rank][slot] && any_open;
        raw[DF_RESERVED]                    = reserved[rank][slot];
        raw[DF_CKE_LOW]                     = cke_low[rank][slot];
        // State rules and the refresh gap have no distance to report.
        group_short[group][DF_ACT_OPEN]     = '0;
        group_short[group][DF_CMD_CLOSED]   = '0;
        group_short[group][DF_NOT_IDLE]     = '0;
        group_short[group][DF_RESERVED]     = '0;
        group_short[group][DF_CKE_LOW]      = '0;
        group_short[group][DF_REFRESH_OWED] = '0;
        // A cycle in DRAM reset checks nothing.
        group_fault[group]                  = mode_i.dram_rst ? '0 : (raw & mode_i.fault_en);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fault vector and first violation: a one-hot priority inside each group and across groups,
  // then an AND-OR of the fields, so no long mux chain follows the compares.
  // ---------------------------------------------------------------------------------------------
  logic [Groups-1:0]                    group_any;
  logic [Groups-1:0]                    group_first;
  logic [Groups-1:0][DT_NUM_FAULTS-1:0] code_first;

  // The lowest set bit as a one-hot, by the common log-depth select: the lowest code inside
  // each group, then the lowest group.
  always_comb begin
    fault_o = '0;
    for (int group = 0; group < Groups; group++) begin
      fault_o = fault_o | group_fault[group];
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : gen_code_first
    cmn_lowest_onehot #(
        .WIDTH(DT_NUM_FAULTS)
    ) u_code_sel (
        .req_i   (group_fault[group]),
        .onehot_o(code_first[group]),
        .any_o   (group_any[group])
    );
  end

  // verilator lint_off PINCONNECTEMPTY
  // Whether any group faults is fault_o already.
  cmn_lowest_onehot #(
      .WIDTH(Groups)
  ) u_group_sel (
      .req_i   (group_any),
      .onehot_o(group_first),
      .any_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    logic [$bits(dcmd_e)-1:0] cmd_bits;
    viol_o   = '0;
    cmd_bits = '0;
    for (int group = 0; group < Groups; group++) begin
      logic [DT_CODE_W-1:0] code_num;
      logic [ DT_CNT_W-1:0] shortfall;
      code_num  = '0;
      shortfall = '0;
      for (int code = 0; code < DT_NUM_FAULTS; code++) begin
        code_num  = code_num | ({DT_CODE_W{code_first[group][code]}} & DT_CODE_W'(code));
        shortfall = shortfall | ({DT_CNT_W{code_first[group][code]}} & group_short[group][code]);
      end
      if (group_first[group]) begin
        viol_o.code      = viol_o.code | code_num;
        viol_o.rank      = viol_o.rank | DT_RANK_W'(group % RANKS);
        viol_o.slot      = viol_o.slot | DT_SLOT_W'(group / RANKS);
        cmd_bits         = cmd_bits | cmd_i[group/RANKS].cmd;
        viol_o.bank      = viol_o.bank | cmd_i[group/RANKS].bank;
        viol_o.addr      = viol_o.addr | cmd_i[group/RANKS].addr;
        viol_o.shortfall = viol_o.shortfall | DT_SHORT_W'(shortfall);
      end
    end
    viol_o.cmd = dcmd_e'(cmd_bits);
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

  // Only enabled faults leave the unit, none in a DRAM reset cycle, and the first violation
  // is one of them.
  a_fault_enabled :
  assert property ((fault_o & ~mode_i.fault_en) == '0);
  a_quiet_in_dram_reset :
  assert property (mode_i.dram_rst |-> (fault_o == '0));
  a_first_is_a_fault :
  assert property ((fault_o != '0) |-> fault_o[viol_o.code]);
  a_one_first_group :
  assert property ($onehot0(group_first));
  for (genvar rank = 0; rank < RANKS; rank++) begin : gen_rank_asserts
    for (genvar slot = 0; slot < PHASES; slot++) begin : gen_slot_asserts
      // A command is executed or refused for CKE, never both.
      a_exec_or_cke_low :
      assert property (!(bus[rank][slot] && cke_low[rank][slot]));
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
