// ddr3_reg_pkg: register map of the DDR3 command-timing checker beyond the common frame
// (cmn_reg_pkg): addresses, field positions (<REGISTER>_<FIELD>_LSB and _W) and configuration
// reason codes. The specification's register map (doc/ddr3/registers.rst) is the reference.

package ddr3_reg_pkg;

  import ddr3_pkg::*;

  localparam logic [31:0] DDR3_MAGIC = 32'h4444_5233;
  localparam logic [31:0] DDR3_VERSION = 32'h0001_0000;
  localparam int unsigned DDR3_REG_W = 32;
  localparam int unsigned DDR3_NUM_REASONS = 48;

  // -------------------------------------------------------------------------------------------
  // Fixed registers of this map (low page 0x000-0x07F; the frame's are in cmn_reg_pkg)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REG_PARAM = 'h002;
  localparam int unsigned REG_PARAM_DEPTH = 'h003;
  localparam int unsigned REG_PARAM_HIST_BASE = 'h004;
  localparam int unsigned REG_PARAM_CODES = 'h005;
  localparam int unsigned REG_FAULT_STICKY = 'h030;
  localparam int unsigned REG_FV_INFO = 'h031;
  localparam int unsigned REG_FV_ADDR = 'h032;
  localparam int unsigned REG_FV_SHORTFALL = 'h033;
  localparam int unsigned REG_FV_TIME = 'h034;
  localparam int unsigned REG_FV_TIME_HI = 'h035;

  // REG_PARAM
  localparam int unsigned PARAM_PHASES_LSB = 0;
  localparam int unsigned PARAM_PHASES_W = 3;
  localparam int unsigned PARAM_RANKS_LSB = 8;
  localparam int unsigned PARAM_RANKS_W = 3;
  localparam int unsigned PARAM_ROW_W_LSB = 16;
  localparam int unsigned PARAM_ROW_W_W = 5;
  localparam int unsigned PARAM_ENTRY_WORDS_LSB = 24;
  localparam int unsigned PARAM_ENTRY_WORDS_W = 4;
  // REG_PARAM_CODES
  localparam int unsigned PARAM_CODES_FAULTS_LSB = 0;
  localparam int unsigned PARAM_CODES_FAULTS_W = 8;
  localparam int unsigned PARAM_CODES_CNT_W_LSB = 8;
  localparam int unsigned PARAM_CODES_CNT_W_W = 8;
  localparam int unsigned PARAM_CODES_REASONS_LSB = 16;
  localparam int unsigned PARAM_CODES_REASONS_W = 8;
  // REG_IRQ_ENABLE, REG_IRQ_PENDING: the frame's causes only
  localparam int unsigned IRQ_LSB = 0;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned DDR3_NUM_IRQ = 5;
  // REG_COMMIT_STATUS
  localparam int unsigned COMMIT_STATUS_REASON_W = 6;
  // REG_COMMIT_COUNT, REG_FAULT_COUNTk
  localparam int unsigned COUNT_LSB = 0;
  localparam int unsigned COUNT_W = 16;
  // REG_FAULT_STICKY
  localparam int unsigned FAULT_STICKY_LSB = 0;
  localparam int unsigned FAULT_STICKY_W = 24;
  // REG_FV_INFO
  localparam int unsigned FV_INFO_CODE_LSB = 0;
  localparam int unsigned FV_INFO_CODE_W = 5;
  localparam int unsigned FV_INFO_RANK_LSB = 8;
  localparam int unsigned FV_INFO_RANK_W = 2;
  localparam int unsigned FV_INFO_BANK_LSB = 12;
  localparam int unsigned FV_INFO_BANK_W = 3;
  localparam int unsigned FV_INFO_CMD_LSB = 16;
  localparam int unsigned FV_INFO_CMD_W = 4;
  localparam int unsigned FV_INFO_SLOT_LSB = 20;
  localparam int unsigned FV_INFO_SLOT_W = 2;
  localparam int unsigned FV_INFO_VALID_LSB = 31;
  localparam int unsigned FV_INFO_VALID_W = 1;
  // REG_FV_ADDR, REG_FV_SHORTFALL
  localparam int unsigned FV_ADDR_LSB = 0;
  localparam int unsigned FV_ADDR_W = 16;
  localparam int unsigned FV_SHORTFALL_LSB = 0;
  localparam int unsigned FV_SHORTFALL_W = 16;
  // REG_SERR_ADDR
  localparam int unsigned SERR_ADDR_LSB = 0;
  localparam int unsigned SERR_ADDR_W = 16;

  // -------------------------------------------------------------------------------------------
  // Configuration regions: staged and active copies, same layout
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CFG_FAULT_EN = 'h00;
  localparam int unsigned CFG_CTRL = 'h01;
  localparam int unsigned CFG_MODE = 'h02;
  localparam int unsigned CFG_LIMIT0 = 'h10;  // CFG_LIMIT0 + i, limits in struct order
  localparam int unsigned DDR3_NUM_LIMITS = 22;  // 21 ten-bit limits and t_refi
  localparam int unsigned CFG_REFI = CFG_LIMIT0 + DDR3_NUM_LIMITS - 1;

  // CFG_FAULT_EN
  localparam int unsigned FAULT_EN_LSB = 0;
  localparam int unsigned FAULT_EN_W = 24;
  // CFG_CTRL
  localparam int unsigned CTRL_TRIG_IN_EN_LSB = 0;
  localparam int unsigned CTRL_TRIG_IN_EN_W = 1;
  localparam int unsigned CTRL_FREEZE_COUNT_LSB = 16;
  localparam int unsigned CTRL_FREEZE_COUNT_W = 16;
  // CFG_MODE
  localparam int unsigned MODE_BL_MODE_LSB = 0;
  localparam int unsigned MODE_BL_MODE_W = 2;
  localparam int unsigned MODE_AL_MODE_LSB = 4;
  localparam int unsigned MODE_AL_MODE_W = 2;
  localparam int unsigned MODE_CL_LSB = 8;
  localparam int unsigned MODE_CL_W = 5;
  localparam int unsigned MODE_CWL_LSB = 16;
  localparam int unsigned MODE_CWL_W = 5;
  localparam int unsigned MODE_NWR_LSB = 24;
  localparam int unsigned MODE_NWR_W = 5;
  // CFG_LIMITi
  localparam int unsigned LIMIT_LSB = 0;
  localparam int unsigned LIMIT_W = 10;
  localparam int unsigned REFI_LSB = 0;
  localparam int unsigned REFI_W = 16;

  // -------------------------------------------------------------------------------------------
  // History window
  // -------------------------------------------------------------------------------------------
  localparam int unsigned HIST_WINDOW_MIN_BASE = 'h1000;
  localparam int unsigned HIST_TIME_LO_WORD = 0;
  localparam int unsigned HIST_TIME_HI_WORD = 1;
  localparam int unsigned HIST_SLOT0_WORD = 2;  // slot p at HIST_SLOT0_WORD + p
  // Slot word of an entry: the bus fields of ddr3_cmd_t.
  localparam int unsigned HSLOT_VALID_LSB = 31;
  localparam int unsigned HSLOT_VALID_W = 1;
  localparam int unsigned HSLOT_CMD_LSB = 27;
  localparam int unsigned HSLOT_CMD_W = 4;
  localparam int unsigned HSLOT_RANK_MASK_LSB = 23;
  localparam int unsigned HSLOT_RANK_MASK_W = 4;
  localparam int unsigned HSLOT_RANK_LSB = 21;
  localparam int unsigned HSLOT_RANK_W = 2;
  localparam int unsigned HSLOT_BANK_LSB = 18;
  localparam int unsigned HSLOT_BANK_W = 3;
  localparam int unsigned HSLOT_ADDR_LSB = 2;
  localparam int unsigned HSLOT_ADDR_W = 16;
  localparam int unsigned HSLOT_AP_LSB = 1;
  localparam int unsigned HSLOT_AP_W = 1;
  localparam int unsigned HSLOT_BC4_LSB = 0;
  localparam int unsigned HSLOT_BC4_W = 1;
  // CKE word at HIST_SLOT0_WORD + PHASES: CKE of every rank in slot p at [4p+3:4p].
  localparam int unsigned HCKE_SLOT_W = 4;

  // Words of one entry: the time, one word per slot and the CKE word, rounded up to a power
  // of two so that the window is aligned.
  function automatic int unsigned ddr3_entry_words(int unsigned phases);
    return (phases > 1) ? 8 : 4;
  endfunction

  function automatic int unsigned ddr3_hist_base(int unsigned depth, int unsigned phases);
    int unsigned window;
    window = depth * ddr3_entry_words(phases);
    return (window > HIST_WINDOW_MIN_BASE) ? window : HIST_WINDOW_MIN_BASE;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Configuration reason codes (lowest failing code reported)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REASON_W = 6;
  localparam logic [REASON_W-1:0] REASON_NONE = 6'd0;
  localparam logic [REASON_W-1:0] REASON_FREEZE_ABOVE_DEPTH = 6'd1;
  localparam logic [REASON_W-1:0] REASON_BL_MODE_BAD = 6'd2;
  localparam logic [REASON_W-1:0] REASON_CL_BAD = 6'd3;
  localparam logic [REASON_W-1:0] REASON_CWL_BAD = 6'd4;
  localparam logic [REASON_W-1:0] REASON_AL_BAD = 6'd5;
  localparam logic [REASON_W-1:0] REASON_NWR_BAD = 6'd6;
  localparam logic [REASON_W-1:0] REASON_LIMIT0_ZERO = 6'd7;  // + limit index, 7 to 28
  localparam logic [REASON_W-1:0] REASON_REFI_BELOW_RFC = 6'd29;
  // A limit below the standard's floor in nCK, in the order of DDR3_FLOOR_IDX.
  localparam logic [REASON_W-1:0] REASON_FLOOR0 = 6'd30;  // + floor position, 30 to 44
  localparam logic [REASON_W-1:0] REASON_CL_CWL_PAIR_BAD = 6'd45;
  localparam logic [REASON_W-1:0] REASON_RC_BELOW_RAS_RP = 6'd46;
  localparam logic [REASON_W-1:0] REASON_XS_NOT_ABOVE_RFC = 6'd47;
  localparam logic [REASON_W-1:0] REASON_FAW_BELOW_RRD = 6'd48;

  // Mode value ranges of the standard's mode registers.
  localparam int unsigned CL_MIN = 5;
  localparam int unsigned CL_MAX = 16;
  localparam int unsigned CWL_MIN = 5;
  localparam int unsigned CWL_MAX = 12;

  // Limits with a floor in nCK (the standard's max(n nCK, t ns) and fixed nCK values), as
  // limit indices of ddr3_cfg_limit with their floors: tRTP, tRRD, tCCD, tWTR, tMRD, tMOD,
  // tZQinit, tZQoper, tZQCS, tXP, tXS, tXSDLL, tCKE, tCKESR, and tREFI (the checker's own
  // floor: at most one refresh tick per DFI cycle).
  localparam int unsigned DDR3_NUM_FLOORS = 15;
  localparam int unsigned DDR3_FLOOR_IDX[DDR3_NUM_FLOORS] = '{
      4,
      6,
      8,
      9,
      11,
      12,
      13,
      14,
      15,
      16,
      17,
      18,
      19,
      20,
      21
  };
  localparam int unsigned DDR3_FLOOR_NCK[DDR3_NUM_FLOORS] = '{
      4,
      4,
      4,
      4,
      4,
      12,
      512,
      256,
      64,
      3,
      5,
      512,
      3,
      4,
      4
  };

  // CAS latencies of the standard's speed bins at each CAS write latency: CL from
  // CWL_CL_MIN[cwl - 5] to CWL_CL_MAX[cwl - 5]; CWL 11 and 12 have no speed bin (min > max).
  localparam int unsigned DDR3_NUM_CWL = 8;
  localparam int unsigned CWL_CL_MIN[DDR3_NUM_CWL] = '{5, 6, 7, 8, 10, 11, 1, 1};
  localparam int unsigned CWL_CL_MAX[DDR3_NUM_CWL] = '{6, 8, 10, 11, 13, 14, 0, 0};

  // -------------------------------------------------------------------------------------------
  // Limit i of the configuration struct, in the order of CFG_LIMITi (t_refi last)
  // -------------------------------------------------------------------------------------------
  // Only the limit fields are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [15:0] ddr3_cfg_limit(ddr3_cfg_t cfg, int unsigned idx);
    logic [15:0] value;
    case (idx)
      0: value = 16'(cfg.t_rcd);
      1: value = 16'(cfg.t_rp);
      2: value = 16'(cfg.t_ras);
      3: value = 16'(cfg.t_rc);
      4: value = 16'(cfg.t_rtp);
      5: value = 16'(cfg.t_wr);
      6: value = 16'(cfg.t_rrd);
      7: value = 16'(cfg.t_faw);
      8: value = 16'(cfg.t_ccd);
      9: value = 16'(cfg.t_wtr);
      10: value = 16'(cfg.t_rfc);
      11: value = 16'(cfg.t_mrd);
      12: value = 16'(cfg.t_mod);
      13: value = 16'(cfg.t_zqinit);
      14: value = 16'(cfg.t_zqoper);
      15: value = 16'(cfg.t_zqcs);
      16: value = 16'(cfg.t_xp);
      17: value = 16'(cfg.t_xs);
      18: value = 16'(cfg.t_xsdll);
      19: value = 16'(cfg.t_cke);
      20: value = 16'(cfg.t_ckesr);
      21: value = cfg.t_refi;
      default: value = '0;
    endcase
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The struct with limit i replaced by the low bits of value.
  function automatic ddr3_cfg_t ddr3_cfg_set_limit(ddr3_cfg_t cfg, int unsigned idx,
                                                   logic [15:0] value);
    ddr3_cfg_t merged;
    merged = cfg;
    case (idx)
      0: merged.t_rcd = value[DT_LIM_W-1:0];
      1: merged.t_rp = value[DT_LIM_W-1:0];
      2: merged.t_ras = value[DT_LIM_W-1:0];
      3: merged.t_rc = value[DT_LIM_W-1:0];
      4: merged.t_rtp = value[DT_LIM_W-1:0];
      5: merged.t_wr = value[DT_LIM_W-1:0];
      6: merged.t_rrd = value[DT_LIM_W-1:0];
      7: merged.t_faw = value[DT_LIM_W-1:0];
      8: merged.t_ccd = value[DT_LIM_W-1:0];
      9: merged.t_wtr = value[DT_LIM_W-1:0];
      10: merged.t_rfc = value[DT_LIM_W-1:0];
      11: merged.t_mrd = value[DT_LIM_W-1:0];
      12: merged.t_mod = value[DT_LIM_W-1:0];
      13: merged.t_zqinit = value[DT_LIM_W-1:0];
      14: merged.t_zqoper = value[DT_LIM_W-1:0];
      15: merged.t_zqcs = value[DT_LIM_W-1:0];
      16: merged.t_xp = value[DT_LIM_W-1:0];
      17: merged.t_xs = value[DT_LIM_W-1:0];
      18: merged.t_xsdll = value[DT_LIM_W-1:0];
      19: merged.t_cke = value[DT_LIM_W-1:0];
      20: merged.t_ckesr = value[DT_LIM_W-1:0];
      21: merged.t_refi = value[DT_REFI_W-1:0];
      default: merged = cfg;
    endcase
    return merged;
  endfunction

endpackage
