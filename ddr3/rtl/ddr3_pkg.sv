// ddr3_pkg: shared definitions of the DDR3 command-timing checker: defaults, the DFI slot
// struct, decoded commands, fault codes, the configuration struct and the violation record.
// The specification (doc/ddr3/) is the reference for every value.

package ddr3_pkg;

  // ---------------------------------------------------------------------------------------------
  // Default parameters. Internal structs are sized for the largest legal instance (4 ranks,
  // 16 row bits, 4 phases); the parameters say how much of them is used.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DT_PHASES = 2;
  localparam int unsigned DT_RANKS = 1;
  localparam int unsigned DT_ROW_W = 16;
  localparam int unsigned DT_HIST_DEPTH = 64;
  localparam int unsigned DT_BANKS = 8;
  localparam int unsigned DT_BANK_W = 3;
  localparam int unsigned DT_MAX_RANKS = 4;
  localparam int unsigned DT_RANK_W = 2;
  localparam int unsigned DT_MAX_PHASES = 4;
  localparam int unsigned DT_SLOT_W = 2;
  localparam int unsigned DT_MAX_ROW_W = 16;
  localparam int unsigned DT_LIM_W = 10;  // timing limits in nCK, 1..1023
  localparam int unsigned DT_REFI_W = 16;  // tREFI in nCK
  localparam int unsigned DT_EVT_W = 16;  // saturating counters
  localparam int unsigned DT_SHORT_W = 16;  // shortfall in nCK

  // ---------------------------------------------------------------------------------------------
  // Watched DFI command slot (default of the type parameter, RANKS = 1, ROW_W = 16). A build
  // with other RANKS or ROW_W passes its own struct with the same field names.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [DT_RANKS-1:0]  cke;
    logic [DT_RANKS-1:0]  cs_n;
    logic                 ras_n;
    logic                 cas_n;
    logic                 we_n;
    logic [DT_BANK_W-1:0] bank;
    logic [DT_ROW_W-1:0]  address;
  } ddr3_slot_t;

  // ---------------------------------------------------------------------------------------------
  // Decoded commands
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    DCMD_NOP  = 4'd0,   // NOP or DES, CKE unchanged
    DCMD_ACT  = 4'd1,
    DCMD_RD   = 4'd2,   // RD, RDA (ap), BC4 (bc)
    DCMD_WR   = 4'd3,   // WR, WRA (ap), BC4 (bc)
    DCMD_PRE  = 4'd4,   // one bank
    DCMD_PREA = 4'd5,   // all banks (A10 high)
    DCMD_REF  = 4'd6,
    DCMD_SRE  = 4'd7,   // REF with CKE falling: self-refresh entry
    DCMD_MRS  = 4'd8,
    DCMD_ZQCL = 4'd9,
    DCMD_ZQCS = 4'd10,
    DCMD_PDE  = 4'd11,  // NOP/DES with CKE falling: power-down entry
    DCMD_PDX  = 4'd12,  // CKE rising out of power-down
    DCMD_SRX  = 4'd13,  // CKE rising out of self-refresh
    DCMD_RSVD = 4'd14   // reserved encoding (see the specification)
  } dcmd_e;

  // One decoded slot. rank_mask has a bit per selected rank (cs_n low); rank is the lowest.
  typedef struct packed {
    logic                    valid;      // not NOP/DES with CKE unchanged
    dcmd_e                   cmd;
    logic [DT_MAX_RANKS-1:0] rank_mask;
    logic [DT_RANK_W-1:0]    rank;
    logic [DT_BANK_W-1:0]    bank;
    logic [DT_MAX_ROW_W-1:0] addr;       // row (ACT), column (RD/WR), opcode (MRS)
    logic                    ap;         // auto-precharge (RDA/WRA)
    logic                    bc4;        // burst chop in effect for this RD/WR
    logic [DT_MAX_RANKS-1:0] cke_prev;   // CKE per rank in the previous slot
    logic [DT_MAX_RANKS-1:0] cke;        // CKE per rank in this slot
    logic [DT_MAX_RANKS-1:0] self_ref;   // rank in self-refresh before this slot
  } ddr3_cmd_t;

  // ---------------------------------------------------------------------------------------------
  // Fault codes: bit positions of the fault vector, in the order of the specification's table
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DF_ACT_OPEN = 0;  // ACT to an open bank
  localparam int unsigned DF_CMD_CLOSED = 1;  // RD/WR to a closed or auto-precharging bank
  localparam int unsigned DF_NOT_IDLE = 2;  // REF, SRE, MRS or ZQ with a bank of the rank open
  localparam int unsigned DF_RESERVED = 3;  // reserved command encoding
  localparam int unsigned DF_CKE_LOW = 4;  // command to a rank with CKE low, other than exit
  localparam int unsigned DF_TRCD = 5;
  localparam int unsigned DF_TRP = 6;  // PRE, PREA or implied auto-precharge to ACT
  localparam int unsigned DF_TRAS = 7;
  localparam int unsigned DF_TRC = 8;
  localparam int unsigned DF_TRTP = 9;
  localparam int unsigned DF_TWR = 10;
  localparam int unsigned DF_TRRD = 11;
  localparam int unsigned DF_TFAW = 12;
  localparam int unsigned DF_TCCD = 13;
  localparam int unsigned DF_TWTR = 14;
  localparam int unsigned DF_TRTW = 15;  // read to write turnaround
  localparam int unsigned DF_TRFC = 16;
  localparam int unsigned DF_TMRD = 17;
  localparam int unsigned DF_TMOD = 18;
  localparam int unsigned DF_TZQ = 19;  // tZQinit, tZQoper, tZQCS
  localparam int unsigned DF_TXP = 20;
  localparam int unsigned DF_TXS = 21;  // tXS, tXSDLL
  localparam int unsigned DF_TCKE = 22;  // tCKE, tCKESR
  localparam int unsigned DF_REFRESH_OWED = 23;  // a ninth refresh postponed
  localparam int unsigned DT_NUM_FAULTS = 24;
  localparam int unsigned DT_CODE_W = 5;

  // Checks of the rules unit's per-bank and per-rank modules, in their local order.
  localparam int unsigned DB_ACT_OPEN = 0;
  localparam int unsigned DB_CMD_CLOSED = 1;
  localparam int unsigned DB_TRP = 2;
  localparam int unsigned DB_TRAS = 3;
  localparam int unsigned DB_TRTP = 4;
  localparam int unsigned DB_TWR = 5;
  localparam int unsigned DT_BANK_CHECKS = 6;
  localparam int unsigned DR_TRRD = 0;
  localparam int unsigned DR_TFAW = 1;
  localparam int unsigned DR_TCCD = 2;
  localparam int unsigned DR_TWTR = 3;
  localparam int unsigned DR_TRTW = 4;
  localparam int unsigned DR_TRFC = 5;
  localparam int unsigned DR_TMRD = 6;
  localparam int unsigned DR_TMOD = 7;
  localparam int unsigned DR_TZQ = 8;
  localparam int unsigned DR_TXP = 9;
  localparam int unsigned DR_TXS = 10;
  localparam int unsigned DR_TCKE = 11;
  localparam int unsigned DR_REFRESH_OWED = 12;
  localparam int unsigned DT_RANK_CHECKS = 13;

  // Burst modes of MR0 BL.
  typedef enum logic [1:0] {
    BLMODE_BL8  = 2'd0,
    BLMODE_OTF  = 2'd1,
    BLMODE_BC4  = 2'd2,
    BLMODE_RSVD = 2'd3
  } bl_mode_e;

  // ---------------------------------------------------------------------------------------------
  // Tracked mode and the limits of one D cycle (output of the mode unit, D flops). Every limit is
  // in nCK; a per-slot limit is the limit minus the slot number, floored at 0, so the E stage
  // compares an elapsed-time counter with it directly.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DT_CNT_W = 12;  // per-bank and per-rank elapsed-time counters

  typedef struct packed {
    bl_mode_e   bl_mode;
    logic [4:0] cl;
    logic [4:0] cwl;
    logic [4:0] al;
    logic [4:0] nwr;
  } ddr3_rank_mode_t;

  // Limits that do not depend on the mode.
  typedef struct packed {
    logic [DT_CNT_W-1:0]  rp;
    logic [DT_CNT_W-1:0]  ras;
    logic [DT_CNT_W-1:0]  rc;
    logic [DT_CNT_W-1:0]  rrd;
    logic [DT_CNT_W-1:0]  faw;
    logic [DT_CNT_W-1:0]  ccd;
    logic [DT_CNT_W-1:0]  rfc;
    logic [DT_CNT_W-1:0]  mrd;
    logic [DT_CNT_W-1:0]  mod;
    logic [DT_CNT_W-1:0]  zqinit;
    logic [DT_CNT_W-1:0]  zqoper;
    logic [DT_CNT_W-1:0]  zqcs;
    logic [DT_CNT_W-1:0]  xp;
    logic [DT_CNT_W-1:0]  xs;
    logic [DT_CNT_W-1:0]  xsdll;
    logic [DT_CNT_W-1:0]  cke;
    logic [DT_CNT_W-1:0]  ckesr;
    logic [DT_REFI_W-1:0] refi;    // tREFI itself (the refresh debt's clock reload)
  } ddr3_lim_t;

  // Limits that follow the tracked mode of a rank; where there are two, index 0 has the burst
  // term 4 and index 1 the burst term 2 (rtw: a chopped RD; wr, wtr, wra: a WR under BC4 fixed).
  typedef struct packed {
    logic [DT_CNT_W-1:0]      rcd;  // tRCD - AL
    logic [DT_CNT_W-1:0]      rtp;  // AL + max(tRTP, 4)
    logic [1:0][DT_CNT_W-1:0] wr;   // WL + BL/2 + tWR
    logic [1:0][DT_CNT_W-1:0] wtr;  // WL + BL/2 + tWTR
    logic [1:0][DT_CNT_W-1:0] rtw;  // RL + BL/2 + 2 - WL
    logic [DT_CNT_W-1:0]      rda;  // AL + max(tRTP, 4) + tRP
    logic [1:0][DT_CNT_W-1:0] wra;  // WL + BL/2 + nWR + tRP
  } ddr3_rank_lim_t;

  // What each rank executes in each slot, decoded in D from the slot's command and CKE: a bus
  // command executes on a selected rank with CKE high in the previous slot and, except for the
  // REF that enters self-refresh, in this one.
  typedef logic [DT_MAX_RANKS-1:0][DT_MAX_PHASES-1:0] ddr3_rank_slots_t;
  typedef struct packed {
    ddr3_rank_slots_t act;
    ddr3_rank_slots_t rd;
    ddr3_rank_slots_t wr;
    ddr3_rank_slots_t pre_one;
    ddr3_rank_slots_t pre_all;
    ddr3_rank_slots_t ref_stay;  // REF with CKE staying high
    ddr3_rank_slots_t sre;
    ddr3_rank_slots_t mrs;
    ddr3_rank_slots_t zqcl;
    ddr3_rank_slots_t zqcs;
    ddr3_rank_slots_t refc;  // REF, SRE, MRS, ZQCL or ZQCS: needs every bank idle
    ddr3_rank_slots_t bus;  // any executed bus command
    ddr3_rank_slots_t pde;
    ddr3_rank_slots_t cke_fall;
    ddr3_rank_slots_t cke_rise;
    ddr3_rank_slots_t srx;
    ddr3_rank_slots_t self_ref;
    ddr3_rank_slots_t cke_low;
    ddr3_rank_slots_t reserved;
    // RD or WR whose burst term BL/2 is 2: a RD chopped by the rank's MR0 (BC4 fixed) or on the
    // fly (A12 low); a WR only under BC4 fixed, its on-the-fly chop timed as a BL8.
    ddr3_rank_slots_t short_burst;
    logic [DT_MAX_PHASES-1:0] ap;
    logic [DT_MAX_PHASES-1:0][DT_BANKS-1:0] bank_hit;  // one-hot bank address
    // [slot][earlier]: an earlier slot of the cycle addresses the same bank.
    logic [DT_MAX_PHASES-1:0][DT_MAX_PHASES-1:0] same_bank;
  } ddr3_exec_t;

  typedef struct packed {
    logic                                                 dram_rst;   // dfi_reset_n low
    ddr3_exec_t                                           exec;
    logic [DT_NUM_FAULTS-1:0]                             fault_en;
    ddr3_rank_mode_t [DT_MAX_RANKS-1:0]                   rank_mode;
    ddr3_lim_t [DT_MAX_PHASES-1:0]                        lim;
    ddr3_rank_lim_t [DT_MAX_PHASES-1:0][DT_MAX_RANKS-1:0] rank_lim;
  } ddr3_mode_t;

  // Per-slot values of one limit: entry s is the limit minus s, floored at 0.
  typedef logic [DT_MAX_PHASES-1:0][DT_CNT_W-1:0] ddr3_lims_t;

  // One minimum-distance check of slot `slot`. The latest earlier event is in slot q < slot of
  // the same cycle when event_slots has one there (the distance slot - q is below the limit
  // exactly when the limit minus that distance is above 0), else counter + slot nCK back
  // (below the limit when the counter is below the limit minus slot). The compare has only
  // flops as operands; the events select its result afterwards. The difference is the
  // shortfall. Returns {violated, shortfall}.
  function automatic logic [DT_CNT_W:0] ddr3_dist_check(
      logic [DT_MAX_PHASES-1:0] event_slots, int unsigned slot, logic [DT_CNT_W-1:0] counter,
      ddr3_lims_t lims);
    logic                violated;
    logic [DT_CNT_W-1:0] shortfall;
    violated  = counter < lims[slot];
    shortfall = lims[slot] - counter;
    for (int unsigned earlier = 0; earlier < slot; earlier++) begin
      if (event_slots[earlier]) begin
        violated  = (lims[slot-earlier] != '0);
        shortfall = lims[slot-earlier];
      end
    end
    return {violated, shortfall};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The configuration struct: every limit in nCK, the mode values used until the first MRS to
  // each mode register, enables and the history freeze count.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [DT_NUM_FAULTS-1:0] fault_en;
    logic                     trig_in_en;    // trig_i freezes the history
    logic [15:0]              freeze_count;  // history entries kept after the trigger
    // Mode values before the first MRS to MR0, MR1, MR2.
    bl_mode_e                 bl_mode;
    logic [4:0]               cl;
    logic [4:0]               cwl;
    logic [1:0]               al_mode;       // MR1 AL: 0 disabled, 1 CL-1, 2 CL-2
    logic [4:0]               nwr;           // MR0 write recovery for auto-precharge, nCK
    // Limits.
    logic [DT_LIM_W-1:0]      t_rcd;
    logic [DT_LIM_W-1:0]      t_rp;
    logic [DT_LIM_W-1:0]      t_ras;
    logic [DT_LIM_W-1:0]      t_rc;
    logic [DT_LIM_W-1:0]      t_rtp;
    logic [DT_LIM_W-1:0]      t_wr;
    logic [DT_LIM_W-1:0]      t_rrd;
    logic [DT_LIM_W-1:0]      t_faw;
    logic [DT_LIM_W-1:0]      t_ccd;
    logic [DT_LIM_W-1:0]      t_wtr;
    logic [DT_LIM_W-1:0]      t_rfc;
    logic [DT_LIM_W-1:0]      t_mrd;
    logic [DT_LIM_W-1:0]      t_mod;
    logic [DT_LIM_W-1:0]      t_zqinit;
    logic [DT_LIM_W-1:0]      t_zqoper;
    logic [DT_LIM_W-1:0]      t_zqcs;
    logic [DT_LIM_W-1:0]      t_xp;
    logic [DT_LIM_W-1:0]      t_xs;
    logic [DT_LIM_W-1:0]      t_xsdll;
    logic [DT_LIM_W-1:0]      t_cke;
    logic [DT_LIM_W-1:0]      t_ckesr;
    logic [DT_REFI_W-1:0]     t_refi;
  } ddr3_cfg_t;

  // Reset value of both copies: DDR3-1600K (11-11-11, tCK 1.25 ns), 4 Gb, x8 (1 KB page),
  // every check enabled. The specification names the standard's tables these come from.
  function automatic ddr3_cfg_t ddr3_cfg_default();
    ddr3_cfg_t cfg;
    cfg = '0;
    cfg.fault_en = '1;
    cfg.trig_in_en = 1'b1;
    cfg.freeze_count = 16'(DT_HIST_DEPTH / 2);
    cfg.bl_mode = BLMODE_BL8;
    cfg.cl = 5'd11;
    cfg.cwl = 5'd8;
    cfg.al_mode = 2'd0;
    cfg.nwr = 5'd12;
    cfg.t_rcd = DT_LIM_W'(11);
    cfg.t_rp = DT_LIM_W'(11);
    cfg.t_ras = DT_LIM_W'(28);
    cfg.t_rc = DT_LIM_W'(39);
    cfg.t_rtp = DT_LIM_W'(6);
    cfg.t_wr = DT_LIM_W'(12);
    cfg.t_rrd = DT_LIM_W'(5);
    cfg.t_faw = DT_LIM_W'(24);
    cfg.t_ccd = DT_LIM_W'(4);
    cfg.t_wtr = DT_LIM_W'(6);
    cfg.t_rfc = DT_LIM_W'(208);
    cfg.t_mrd = DT_LIM_W'(4);
    cfg.t_mod = DT_LIM_W'(12);
    cfg.t_zqinit = DT_LIM_W'(512);
    cfg.t_zqoper = DT_LIM_W'(256);
    cfg.t_zqcs = DT_LIM_W'(64);
    cfg.t_xp = DT_LIM_W'(5);
    cfg.t_xs = DT_LIM_W'(216);
    cfg.t_xsdll = DT_LIM_W'(512);
    cfg.t_cke = DT_LIM_W'(4);
    cfg.t_ckesr = DT_LIM_W'(5);
    cfg.t_refi = DT_REFI_W'(6240);
    return cfg;
  endfunction

  // Reset value of an instance: the default with the freeze point in the middle of its ring.
  function automatic ddr3_cfg_t ddr3_cfg_reset(int unsigned hist_depth);
    ddr3_cfg_t cfg;
    cfg = ddr3_cfg_default();
    cfg.freeze_count = 16'(hist_depth / 2);
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Violation record of one E cycle: the first enabled violation (lowest slot, then lowest
  // rank, then lowest code). The status unit adds the time.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [DT_CODE_W-1:0]    code;
    logic [DT_RANK_W-1:0]    rank;
    logic [DT_BANK_W-1:0]    bank;
    dcmd_e                   cmd;
    logic [DT_SLOT_W-1:0]    slot;
    logic [DT_MAX_ROW_W-1:0] addr;
    logic [DT_SHORT_W-1:0]   shortfall;  // required minus actual nCK; 0 for state rules
  } ddr3_viol_t;

endpackage
