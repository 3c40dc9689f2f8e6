// ddr3_mode: stage D mode tracking of MR0 (burst length, CL, nWR), MR1 (AL) and MR2 (CWL) per
// rank from the MRS commands the rank executes, configured values before the first MRS to each
// register, and the limits of every rule per slot, registered with the fault enables.

module ddr3_mode
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned RANKS  = DT_RANKS
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  ddr3_cmd_t  [PHASES-1:0] cmd_d_i,
    input  logic                    dram_rst_i,
    // verilator lint_off UNUSEDSIGNAL
    // The history freeze fields of the configuration are not the mode unit's.
    input  ddr3_cfg_t               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output bl_mode_e   [ RANKS-1:0] bl_mode_o,
    output ddr3_mode_t              mode_o
);

  if ((RANKS < 1) || (RANKS > DT_MAX_RANKS)) begin : gen_bad_ranks
    $fatal(1, "ddr3_mode: RANKS must be 1 to 4");
  end
  if ((PHASES != 1) && (PHASES != 2) && (PHASES != 4)) begin : gen_bad_phases
    $fatal(1, "ddr3_mode: PHASES must be 1, 2 or 4");
  end

  localparam logic [1:0] AlClMinus1 = 2'd1;
  localparam logic [1:0] AlClMinus2 = 2'd2;
  // Offsets of the MR0 CL field (two ranges by A2) and of the MR2 CWL field.
  localparam logic [4:0] ClBaseLow = 5'd4;
  localparam logic [4:0] ClBaseHigh = 5'd12;
  localparam logic [4:0] CwlBase = 5'd5;
  localparam logic [DT_CNT_W-1:0] RtpFloor = DT_CNT_W'(4);
  // A12 of a RD or WR: burst chop when MR0 selects on the fly (low: BC4).
  localparam int unsigned BitBc = 12;
  // Burst term BL/2: 4 for a BL8, 2 for a chopped RD and for a WR under BC4 fixed.
  localparam logic [DT_CNT_W-1:0] BurstBl8 = DT_CNT_W'(4);
  localparam logic [DT_CNT_W-1:0] BurstBc4 = DT_CNT_W'(2);
  localparam logic [DT_CNT_W-1:0] TurnGap = DT_CNT_W'(2);

  // verilator lint_off UNUSEDSIGNAL
  // The opcode decoders read their own fields of the MR0 opcode only.
  // MR0 CL: A2 selects the range 5 to 11 or 12 to 16.
  function automatic logic [4:0] mr0_cl(logic [DT_MAX_ROW_W-1:0] op);
    return op[2] ? (ClBaseHigh + 5'(op[6:4])) : (ClBaseLow + 5'(op[6:4]));
  endfunction

  // MR0 write recovery in nCK.
  function automatic logic [4:0] mr0_nwr(logic [DT_MAX_ROW_W-1:0] op);
    logic [4:0] nwr;
    case (op[11:9])
      3'd0: nwr = 5'd16;
      3'd1: nwr = 5'd5;
      3'd2: nwr = 5'd6;
      3'd3: nwr = 5'd7;
      3'd4: nwr = 5'd8;
      3'd5: nwr = 5'd10;
      3'd6: nwr = 5'd12;
      default: nwr = 5'd14;
    endcase
    return nwr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Limit minus slot, floored at 0.
  function automatic logic [DT_CNT_W-1:0] minus_slot(logic [DT_CNT_W:0] limit,
                                                     logic [DT_SLOT_W-1:0] slot);
    logic [DT_CNT_W:0] rest;
    rest = limit - (DT_CNT_W + 1)'(slot);
    if (rest[DT_CNT_W]) begin
      return '0;
    end
    return rest[DT_CNT_W-1:0];
  endfunction

  // A limit or mode value as a signed operand.
  function automatic logic signed [DT_CNT_W+1:0] sgn(logic [DT_CNT_W:0] value);
    return $signed({1'b0, value});
  endfunction

  // A signed sum floored at 0 and saturated to the counter width.
  function automatic logic [DT_CNT_W:0] clamp(logic signed [DT_CNT_W+1:0] value);
    if (value < 0) begin
      return '0;
    end
    if (value > (DT_CNT_W + 2)'(2 ** DT_CNT_W - 1)) begin
      return (DT_CNT_W + 1)'(2 ** DT_CNT_W - 1);
    end
    return value[DT_CNT_W:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tracked registers
  // ---------------------------------------------------------------------------------------------
  bl_mode_e [RANKS-1:0]      bl_q;
  bl_mode_e [RANKS-1:0]      bl_d;
  logic     [RANKS-1:0][4:0] cl_q;
  logic     [RANKS-1:0][4:0] cl_d;
  logic     [RANKS-1:0][4:0] nwr_q;
  logic     [RANKS-1:0][4:0] nwr_d;
  logic     [RANKS-1:0][1:0] al_q;
  logic     [RANKS-1:0][1:0] al_d;
  logic     [RANKS-1:0][4:0] cwl_q;
  logic     [RANKS-1:0][4:0] cwl_d;
  logic     [RANKS-1:0]      seen0_q;
  logic     [RANKS-1:0]      seen0_d;
  logic     [RANKS-1:0]      seen1_q;
  logic     [RANKS-1:0]      seen1_d;
  logic     [RANKS-1:0]      seen2_q;
  logic     [RANKS-1:0]      seen2_d;

  always_comb begin
    bl_d    = bl_q;
    cl_d    = cl_q;
    nwr_d   = nwr_q;
    al_d    = al_q;
    cwl_d   = cwl_q;
    seen0_d = seen0_q;
    seen1_d = seen1_q;
    seen2_d = seen2_q;
    // Later slots win: the last MRS of the cycle to a register is the one that stays.
    for (int slot = 0; slot < PHASES; slot++) begin
      for (int rank = 0; rank < RANKS; rank++) begin
        if ((cmd_d_i[slot].cmd == DCMD_MRS) && cmd_d_i[slot].rank_mask[rank] &&
            cmd_d_i[slot].cke_prev[rank] && cmd_d_i[slot].cke[rank]) begin
          case (cmd_d_i[slot].bank[1:0])
            2'd0: begin
              seen0_d[rank] = 1'b1;
              bl_d[rank]    = bl_mode_e'(cmd_d_i[slot].addr[1:0]);
              cl_d[rank]    = mr0_cl(cmd_d_i[slot].addr);
              nwr_d[rank]   = mr0_nwr(cmd_d_i[slot].addr);
            end
            2'd1: begin
              seen1_d[rank] = 1'b1;
              al_d[rank]    = cmd_d_i[slot].addr[4:3];
            end
            2'd2: begin
              seen2_d[rank] = 1'b1;
              cwl_d[rank]   = CwlBase + 5'(cmd_d_i[slot].addr[5:3]);
            end
            default: begin
            end
          endcase
        end
      end
    end
    // The DRAM's mode registers are lost in its reset.
    if (dram_rst_i) begin
      seen0_d = '0;
      seen1_d = '0;
      seen2_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bl_q    <= {RANKS{BLMODE_BL8}};
      cl_q    <= '0;
      nwr_q   <= '0;
      al_q    <= '0;
      cwl_q   <= '0;
      seen0_q <= '0;
      seen1_q <= '0;
      seen2_q <= '0;
    end else begin
      bl_q    <= bl_d;
      cl_q    <= cl_d;
      nwr_q   <= nwr_d;
      al_q    <= al_d;
      cwl_q   <= cwl_d;
      seen0_q <= seen0_d;
      seen1_q <= seen1_d;
      seen2_q <= seen2_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Mode at the start of the cycle and the limits that follow from it
  // ---------------------------------------------------------------------------------------------
  ddr3_rank_mode_t [RANKS-1:0] cur;

  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      logic [1:0] al_mode;
      cur[rank].bl_mode = seen0_q[rank] ? bl_q[rank] : cfg_i.bl_mode;
      cur[rank].cl      = seen0_q[rank] ? cl_q[rank] : cfg_i.cl;
      cur[rank].nwr     = seen0_q[rank] ? nwr_q[rank] : cfg_i.nwr;
      cur[rank].cwl     = seen2_q[rank] ? cwl_q[rank] : cfg_i.cwl;
      al_mode           = seen1_q[rank] ? al_q[rank] : cfg_i.al_mode;
      case (al_mode)
        AlClMinus1: cur[rank].al = cur[rank].cl - 5'd1;
        AlClMinus2: cur[rank].al = cur[rank].cl - 5'd2;
        default: cur[rank].al = 5'd0;
      endcase
      bl_mode_o[rank] = cur[rank].bl_mode;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // What each rank executes in each slot, so that stage E starts from flops
  // ---------------------------------------------------------------------------------------------
  ddr3_exec_t exec_d;

  always_comb begin
    exec_d = '0;
    for (int slot = 0; slot < PHASES; slot++) begin
      logic bus_cmd;
      logic ref_cmd;
      bus_cmd = cmd_d_i[slot].cmd inside {DCMD_ACT, DCMD_RD, DCMD_WR, DCMD_PRE, DCMD_PREA,
                                          DCMD_REF, DCMD_SRE, DCMD_MRS, DCMD_ZQCL, DCMD_ZQCS,
                                          DCMD_RSVD};
      ref_cmd = (cmd_d_i[slot].cmd == DCMD_REF) || (cmd_d_i[slot].cmd == DCMD_SRE);
      exec_d.ap[slot] = cmd_d_i[slot].ap;
      exec_d.bank_hit[slot][cmd_d_i[slot].bank] = 1'b1;
      for (int earlier = 0; earlier < slot; earlier++) begin
        exec_d.same_bank[slot][earlier] = (cmd_d_i[earlier].bank == cmd_d_i[slot].bank);
      end
      for (int rank = 0; rank < RANKS; rank++) begin
        logic selected;
        logic prev;
        logic now;
        logic cke_ok;
        logic run;
        logic chop;
        selected = cmd_d_i[slot].rank_mask[rank];
        prev = cmd_d_i[slot].cke_prev[rank];
        now = cmd_d_i[slot].cke[rank];
        // The DRAM takes a command only with CKE high at this and the previous clock, except
        // the REF that enters self-refresh.
        cke_ok = prev && (now || ref_cmd);
        run = selected && bus_cmd && cke_ok && (cmd_d_i[slot].cmd != DCMD_RSVD);
        exec_d.cke_low[rank][slot] = selected && bus_cmd && !cke_ok;
        exec_d.reserved[rank][slot] = selected && (cmd_d_i[slot].cmd == DCMD_RSVD);
        exec_d.act[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_ACT);
        exec_d.rd[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_RD);
        exec_d.wr[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_WR);
        // The burst chop by the rank's own MR0: BC4 fixed, or on the fly with A12 low.
        chop = (cur[rank].bl_mode == BLMODE_BC4) ||
            ((cur[rank].bl_mode == BLMODE_OTF) && !cmd_d_i[slot].addr[BitBc]);
        // Burst term 2: a chopped RD, whose data ends two clocks sooner before a WRITE (READ to
        // WRITE, BC4 fixed and on the fly alike); a WR only under BC4 fixed, since the standard
        // times WRITE to READ and WRITE to PRECHARGE of an on-the-fly chop as a BL8.
        exec_d.short_burst[rank][slot] = run &&
            (((cmd_d_i[slot].cmd == DCMD_RD) && chop) ||
             ((cmd_d_i[slot].cmd == DCMD_WR) && (cur[rank].bl_mode == BLMODE_BC4)));
        exec_d.pre_one[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_PRE);
        exec_d.pre_all[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_PREA);
        exec_d.ref_stay[rank][slot] = run && ref_cmd && now;
        exec_d.sre[rank][slot] = run && ref_cmd && !now;
        exec_d.mrs[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_MRS);
        exec_d.zqcl[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_ZQCL);
        exec_d.zqcs[rank][slot] = run && (cmd_d_i[slot].cmd == DCMD_ZQCS);
        exec_d.refc[rank][slot]     = run && (ref_cmd || (cmd_d_i[slot].cmd == DCMD_MRS) ||
                                              (cmd_d_i[slot].cmd == DCMD_ZQCL) ||
                                              (cmd_d_i[slot].cmd == DCMD_ZQCS));
        exec_d.bus[rank][slot] = run;
        exec_d.cke_fall[rank][slot] = prev && !now;
        exec_d.cke_rise[rank][slot] = !prev && now;
        exec_d.pde[rank][slot] = prev && !now && !(run && ref_cmd);
        exec_d.srx[rank][slot] = !prev && now && cmd_d_i[slot].self_ref[rank];
        exec_d.self_ref[rank][slot] = cmd_d_i[slot].self_ref[rank];
      end
    end
  end

  ddr3_mode_t mode_d;

  always_comb begin
    logic [DT_CNT_W:0] rtp_eff;
    logic [DT_CNT_W:0] base[18];
    mode_d          = '0;
    mode_d.dram_rst = dram_rst_i;
    mode_d.exec     = exec_d;
    mode_d.fault_en = cfg_i.fault_en;
    for (int rank = 0; rank < RANKS; rank++) begin
      mode_d.rank_mode[rank] = cur[rank];
    end

    // Limits that do not follow the mode.
    base[0]  = (DT_CNT_W + 1)'(cfg_i.t_rp);
    base[1]  = (DT_CNT_W + 1)'(cfg_i.t_ras);
    base[2]  = (DT_CNT_W + 1)'(cfg_i.t_rc);
    base[3]  = (DT_CNT_W + 1)'(cfg_i.t_rrd);
    base[4]  = (DT_CNT_W + 1)'(cfg_i.t_faw);
    base[5]  = (DT_CNT_W + 1)'(cfg_i.t_ccd);
    base[6]  = (DT_CNT_W + 1)'(cfg_i.t_rfc);
    base[7]  = (DT_CNT_W + 1)'(cfg_i.t_mrd);
    base[8]  = (DT_CNT_W + 1)'(cfg_i.t_mod);
    base[9]  = (DT_CNT_W + 1)'(cfg_i.t_zqinit);
    base[10] = (DT_CNT_W + 1)'(cfg_i.t_zqoper);
    base[11] = (DT_CNT_W + 1)'(cfg_i.t_zqcs);
    base[12] = (DT_CNT_W + 1)'(cfg_i.t_xp);
    base[13] = (DT_CNT_W + 1)'(cfg_i.t_xs);
    base[14] = (DT_CNT_W + 1)'(cfg_i.t_xsdll);
    base[15] = (DT_CNT_W + 1)'(cfg_i.t_cke);
    base[16] = (DT_CNT_W + 1)'(cfg_i.t_ckesr);
    base[17] = '0;
    for (int slot = 0; slot < PHASES; slot++) begin
      mode_d.lim[slot].rp = minus_slot(base[0], DT_SLOT_W'(slot));
      mode_d.lim[slot].ras = minus_slot(base[1], DT_SLOT_W'(slot));
      mode_d.lim[slot].rc = minus_slot(base[2], DT_SLOT_W'(slot));
      mode_d.lim[slot].rrd = minus_slot(base[3], DT_SLOT_W'(slot));
      mode_d.lim[slot].faw = minus_slot(base[4], DT_SLOT_W'(slot));
      mode_d.lim[slot].ccd = minus_slot(base[5], DT_SLOT_W'(slot));
      mode_d.lim[slot].rfc = minus_slot(base[6], DT_SLOT_W'(slot));
      mode_d.lim[slot].mrd = minus_slot(base[7], DT_SLOT_W'(slot));
      mode_d.lim[slot].mod = minus_slot(base[8], DT_SLOT_W'(slot));
      mode_d.lim[slot].zqinit = minus_slot(base[9], DT_SLOT_W'(slot));
      mode_d.lim[slot].zqoper = minus_slot(base[10], DT_SLOT_W'(slot));
      mode_d.lim[slot].zqcs = minus_slot(base[11], DT_SLOT_W'(slot));
      mode_d.lim[slot].xp = minus_slot(base[12], DT_SLOT_W'(slot));
      mode_d.lim[slot].xs = minus_slot(base[13], DT_SLOT_W'(slot));
      mode_d.lim[slot].xsdll = minus_slot(base[14], DT_SLOT_W'(slot));
      mode_d.lim[slot].cke = minus_slot(base[15], DT_SLOT_W'(slot));
      mode_d.lim[slot].ckesr = minus_slot(base[16], DT_SLOT_W'(slot));
      // The refresh debt's clock reloads tREFI at a tick; it counts its own slots.
      mode_d.lim[slot].refi = cfg_i.t_refi;
    end

    rtp_eff = (DT_CNT_W + 1)'(cfg_i.t_rtp);
    if (rtp_eff < (DT_CNT_W + 1)'(RtpFloor)) begin
      rtp_eff = (DT_CNT_W + 1)'(RtpFloor);
    end
    for (int rank = 0; rank < RANKS; rank++) begin
      logic signed [DT_CNT_W+1:0]             al;
      logic signed [DT_CNT_W+1:0]             rl;
      logic signed [DT_CNT_W+1:0]             wl;
      logic        [  DT_CNT_W:0]             rcd;
      logic        [  DT_CNT_W:0]             rtp;
      logic        [  DT_CNT_W:0]             rda;
      logic        [         1:0][DT_CNT_W:0] wr;
      logic        [         1:0][DT_CNT_W:0] wtr;
      logic        [         1:0][DT_CNT_W:0] rtw;
      logic        [         1:0][DT_CNT_W:0] wra;
      logic signed [DT_CNT_W+1:0]             burst[2];
      al       = sgn((DT_CNT_W + 1)'(cur[rank].al));
      rl       = al + sgn((DT_CNT_W + 1)'(cur[rank].cl));
      wl       = al + sgn((DT_CNT_W + 1)'(cur[rank].cwl));
      burst[0] = sgn((DT_CNT_W + 1)'(BurstBl8));
      burst[1] = sgn((DT_CNT_W + 1)'(BurstBc4));
      rcd      = clamp(sgn((DT_CNT_W + 1)'(cfg_i.t_rcd)) - al);
      rtp      = clamp(al + sgn(rtp_eff));
      rda      = clamp(al + sgn(rtp_eff) + sgn((DT_CNT_W + 1)'(cfg_i.t_rp)));
      for (int chop = 0; chop < 2; chop++) begin
        wr[chop] = clamp(wl + burst[chop] + sgn((DT_CNT_W + 1)'(cfg_i.t_wr)));
        wtr[chop] = clamp(wl + burst[chop] + sgn((DT_CNT_W + 1)'(cfg_i.t_wtr)));
        rtw[chop] = clamp(rl + burst[chop] + sgn((DT_CNT_W + 1)'(TurnGap)) - wl);
        wra[chop] = clamp(wl + burst[chop] + sgn((DT_CNT_W + 1)'(cur[rank].nwr)) +
                          sgn((DT_CNT_W + 1)'(cfg_i.t_rp)));
      end
      for (int slot = 0; slot < PHASES; slot++) begin
        mode_d.rank_lim[slot][rank].rcd = minus_slot(rcd, DT_SLOT_W'(slot));
        mode_d.rank_lim[slot][rank].rtp = minus_slot(rtp, DT_SLOT_W'(slot));
        mode_d.rank_lim[slot][rank].rda = minus_slot(rda, DT_SLOT_W'(slot));
        for (int chop = 0; chop < 2; chop++) begin
          mode_d.rank_lim[slot][rank].wr[chop]  = minus_slot(wr[chop], DT_SLOT_W'(slot));
          mode_d.rank_lim[slot][rank].wtr[chop] = minus_slot(wtr[chop], DT_SLOT_W'(slot));
          mode_d.rank_lim[slot][rank].rtw[chop] = minus_slot(rtw[chop], DT_SLOT_W'(slot));
          mode_d.rank_lim[slot][rank].wra[chop] = minus_slot(wra[chop], DT_SLOT_W'(slot));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_o <= '0;
    end else begin
      mode_o <= mode_d;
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

  for (genvar rank = 0; rank < RANKS; rank++) begin : gen_rank_asserts
    // A register is tracked only after an MRS to the rank; a DRAM reset forgets every register.
    logic mrs_hit;
    always_comb begin
      mrs_hit = 1'b0;
      for (int slot = 0; slot < PHASES; slot++) begin
        if ((cmd_d_i[slot].cmd == DCMD_MRS) && cmd_d_i[slot].rank_mask[rank]) begin
          mrs_hit = 1'b1;
        end
      end
    end
    a_seen_needs_mrs :
    assert property (!mrs_hit && ({seen0_q[rank], seen1_q[rank], seen2_q[rank]} == '0) |=>
                     ({seen0_q[rank], seen1_q[rank], seen2_q[rank]} == '0));
    a_reset_forgets :
    assert property (dram_rst_i |=> !seen0_q[rank] && !seen1_q[rank] && !seen2_q[rank]);
    // A tracked MR0 holds no reserved burst length: reserved opcodes never reach it.
    a_bl_not_reserved :
    assert property (seen0_q[rank] |-> (bl_q[rank] != BLMODE_RSVD));
  end
  // The burst term is 2 only on a column command: on a RD when it is chopped, by MR0 or on the
  // fly, on a WR only when the rank's MR0 selects BC4 fixed. On the lowest rank of a RD it is
  // the decoded bc4; every rank follows its own MR0.
  for (genvar rank = 0; rank < RANKS; rank++) begin : gen_burst_asserts
    for (genvar slot = 0; slot < PHASES; slot++) begin : gen_slot
      a_short_burst_column :
      assert property (mode_o.exec.short_burst[rank][slot] |->
                       (mode_o.exec.rd[rank][slot] || mode_o.exec.wr[rank][slot]));
      a_short_burst_all_bc4 :
      assert property ((mode_o.rank_mode[rank].bl_mode == BLMODE_BC4) &&
                       (mode_o.exec.rd[rank][slot] || mode_o.exec.wr[rank][slot]) |->
                       mode_o.exec.short_burst[rank][slot]);
      a_short_burst_none_bl8 :
      assert property (!(mode_o.rank_mode[rank].bl_mode inside {BLMODE_BC4, BLMODE_OTF}) |->
                       !mode_o.exec.short_burst[rank][slot]);
      a_short_burst_wr_bc4_fixed :
      assert property (mode_o.exec.wr[rank][slot] |->
                       (mode_o.exec.short_burst[rank][slot] ==
                        (mode_o.rank_mode[rank].bl_mode == BLMODE_BC4)));
      a_short_burst_rd_chop :
      assert property (exec_d.rd[rank][slot] && (cmd_d_i[slot].rank == DT_RANK_W'(rank)) |->
                       (exec_d.short_burst[rank][slot] == cmd_d_i[slot].bc4));
    end
  end
  // Limits for a later slot are never above those of an earlier one.
  for (genvar slot = 1; slot < PHASES; slot++) begin : gen_slot_asserts
    a_limit_falls_with_slot :
    assert property (mode_o.lim[slot].rp <= mode_o.lim[slot-1].rp);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
