// axi4_reg_pkg: register map of the AXI4 protocol checker bank beyond the common frame
// (cmn_reg_pkg): addresses, field positions (<REGISTER>_<FIELD>_LSB and _W), the capacity
// interrupt and configuration offsets. The specification's register map (doc/axi4/registers.rst)
// is the reference.

package axi4_reg_pkg;

  localparam logic [31:0] AXI4_MAGIC = 32'h4158_4934;
  localparam logic [31:0] AXI4_VERSION = 32'h0001_0000;

  // Fixed registers of this map (below 0x080; the frame's are in cmn_reg_pkg)
  localparam int unsigned REG_PARAM_WIDTHS = 'h002;
  localparam int unsigned REG_PARAM_DATA_W = 'h003;
  localparam int unsigned REG_PARAM_COUNTS = 'h004;
  localparam int unsigned REG_PARAM_DEPTH = 'h005;
  localparam int unsigned REG_PARAM_HIST_BASE = 'h006;
  localparam int unsigned REG_PARAM_CODES = 'h007;
  localparam int unsigned REG_TRACK = 'h02A;
  localparam int unsigned REG_UNPLACED = 'h02C;
  localparam int unsigned REG_FAULT_STICKY_LO = 'h030;
  localparam int unsigned REG_FAULT_STICKY_HI = 'h031;
  localparam int unsigned REG_FV_INFO = 'h032;
  localparam int unsigned REG_FV_ID = 'h033;
  localparam int unsigned REG_FV_ADDR = 'h034;
  localparam int unsigned REG_FV_BEAT = 'h035;
  localparam int unsigned REG_FV_TIME = 'h036;
  localparam int unsigned REG_FV_TIME_HI = 'h037;
  localparam int unsigned REG_CAP_STICKY = 'h03C;
  localparam int unsigned REG_CAP_COUNT0 = 'h03D;  // + event, 3 events

  // REG_PARAM_WIDTHS
  localparam int unsigned PARAM_WIDTHS_ID_W_LSB = 0;
  localparam int unsigned PARAM_WIDTHS_ID_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_ADDR_W_LSB = 8;
  localparam int unsigned PARAM_WIDTHS_ADDR_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_USER_W_LSB = 16;
  localparam int unsigned PARAM_WIDTHS_USER_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_BUS_SIZE_LSB = 24;
  localparam int unsigned PARAM_WIDTHS_BUS_SIZE_W = 3;
  // REG_PARAM_DATA_W
  localparam int unsigned PARAM_DATA_W_VALUE_LSB = 0;
  localparam int unsigned PARAM_DATA_W_VALUE_W = 11;
  // REG_PARAM_COUNTS
  localparam int unsigned PARAM_COUNTS_MAX_WR_LSB = 0;
  localparam int unsigned PARAM_COUNTS_MAX_WR_W = 8;
  localparam int unsigned PARAM_COUNTS_MAX_RD_LSB = 8;
  localparam int unsigned PARAM_COUNTS_MAX_RD_W = 8;
  localparam int unsigned PARAM_COUNTS_EARLY_W_LSB = 16;
  localparam int unsigned PARAM_COUNTS_EARLY_W_W = 8;
  localparam int unsigned PARAM_COUNTS_ENTRY_WORDS_LSB = 24;
  localparam int unsigned PARAM_COUNTS_ENTRY_WORDS_W = 8;
  // REG_PARAM_CODES
  localparam int unsigned PARAM_CODES_FAULTS_LSB = 0;
  localparam int unsigned PARAM_CODES_FAULTS_W = 8;
  localparam int unsigned PARAM_CODES_CNT_W_LSB = 8;
  localparam int unsigned PARAM_CODES_CNT_W_W = 8;
  localparam int unsigned PARAM_CODES_REASONS_LSB = 16;
  localparam int unsigned PARAM_CODES_REASONS_W = 8;
  localparam int unsigned PARAM_CODES_CAP_LSB = 24;
  localparam int unsigned PARAM_CODES_CAP_W = 8;
  // Interrupt causes: the frame's, then the capacity event
  localparam int unsigned AXI4_NUM_IRQ = 6;
  localparam int unsigned IRQ_CAPACITY = 5;
  // REG_STATUS: this block's bits above the frame's
  localparam int unsigned STATUS_WR_LOST_LSB = 12;
  localparam int unsigned STATUS_RD_UNTRACKED_LSB = 13;
  localparam int unsigned STATUS_RD_STUCK_LSB = 14;
  localparam int unsigned STATUS_ARESETN_LSB = 15;
  localparam int unsigned STATUS_UNSYNC_LSB = 16;
  // REG_COMMAND: this block's own code, above the frame's
  localparam logic [3:0] CMD_SYNC = 4'd8;
  // REG_UNPLACED
  localparam int unsigned UNPLACED_COUNT_LSB = 0;
  localparam int unsigned UNPLACED_COUNT_W = 16;
  // REG_COMMIT_STATUS
  localparam int unsigned COMMIT_STATUS_REASON_W = 4;
  // REG_TRACK
  localparam int unsigned TRACK_WRITES_LSB = 0;
  localparam int unsigned TRACK_WRITES_W = 6;
  localparam int unsigned TRACK_READS_LSB = 8;
  localparam int unsigned TRACK_READS_W = 6;
  localparam int unsigned TRACK_EARLY_LSB = 16;
  localparam int unsigned TRACK_EARLY_W = 5;
  // REG_FV_INFO
  localparam int unsigned FV_INFO_CODE_LSB = 0;
  localparam int unsigned FV_INFO_CODE_W = 6;
  localparam int unsigned FV_INFO_CHANNEL_LSB = 8;
  localparam int unsigned FV_INFO_CHANNEL_W = 3;
  localparam int unsigned FV_INFO_VALID_LSB = 31;

  // Configuration offsets (the regions are the frame's)
  localparam int unsigned CFG_FAULT_EN_LO = 'h00;
  localparam int unsigned CFG_FAULT_EN_HI = 'h01;
  localparam int unsigned CFG_CTRL = 'h02;
  localparam int unsigned CFG_READY_LIMIT = 'h03;
  localparam int unsigned CFG_WR_LIMIT = 'h04;
  localparam int unsigned CFG_RD_LIMIT = 'h05;
  localparam int unsigned CFG_WORDS = 6;
  localparam int unsigned CFG_FAULT_EN_HI_W = 18;
  localparam int unsigned CFG_CTRL_TRIG_IN_EN_LSB = 0;
  localparam int unsigned CFG_CTRL_FREEZE_COUNT_LSB = 16;
  localparam int unsigned CFG_CTRL_FREEZE_COUNT_W = 16;
  localparam int unsigned CFG_LIMIT_W = 16;

  // History window: HIST_BASE = max(0x1000, HIST_DEPTH * ENTRY_WORDS)
  function automatic int unsigned axi4_hist_base(int unsigned hist_depth);
    return (hist_depth * 8 > 'h1000) ? hist_depth * 8 : 'h1000;
  endfunction

endpackage
