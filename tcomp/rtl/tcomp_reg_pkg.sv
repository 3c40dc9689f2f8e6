// tcomp_reg_pkg: register map of the lossless trace compressor beyond the common frame
// (cmn_reg_pkg): addresses, field positions (<REGISTER>_<FIELD>_LSB and _W), reason codes.
// The specification's register map (doc/tcomp/registers.rst) is the reference.

package tcomp_reg_pkg;

  localparam logic [31:0] TC_MAGIC = 32'h5443_4D50;
  localparam logic [31:0] TC_VERSION = 32'h0001_0000;

  // -------------------------------------------------------------------------------------------
  // Fixed registers of this map (low page; the frame's are in cmn_reg_pkg)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REG_PARAM = 'h002;
  localparam int unsigned REG_PARAM_RING = 'h003;
  localparam int unsigned REG_PARAM_HIST_BASE = 'h004;
  localparam int unsigned REG_PARAM_SYNC = 'h005;
  localparam int unsigned REG_PARAM_POST = 'h006;
  localparam int unsigned REG_DISARM = 'h013;
  localparam int unsigned REG_SYNC_OLDEST = 'h02A;
  localparam int unsigned REG_TAIL_BITS = 'h02B;
  localparam int unsigned REG_RECORDS_IN = 'h02C;
  localparam int unsigned REG_CYCLES_IN = 'h02D;
  localparam int unsigned REG_WORDS_WRITTEN = 'h02E;
  localparam int unsigned REG_POST_LEFT = 'h02F;
  localparam int unsigned REG_FAULT_STICKY = 'h030;
  localparam int unsigned REG_FV_INFO = 'h031;
  localparam int unsigned REG_FV_WORDS = 'h032;
  localparam int unsigned REG_FV_TIME = 'h034;
  localparam int unsigned REG_FV_TIME_HI = 'h035;
  localparam int unsigned REG_FIELD0 = 'h060;  // REG_FIELD0 + f, f = 0..15

  // REG_PARAM
  localparam int unsigned PARAM_RECORD_W_LSB = 0;
  localparam int unsigned PARAM_RECORD_W_W = 16;
  localparam int unsigned PARAM_NUM_FIELDS_LSB = 16;
  localparam int unsigned PARAM_NUM_FIELDS_W = 8;
  localparam int unsigned PARAM_WORD_REGS_LSB = 24;
  localparam int unsigned PARAM_WORD_REGS_W = 8;
  // REG_PARAM_SYNC
  localparam int unsigned PARAM_SYNC_MIN_LSB = 0;
  localparam int unsigned PARAM_SYNC_MIN_W = 16;
  localparam int unsigned PARAM_SYNC_MAX_LSB = 16;
  localparam int unsigned PARAM_SYNC_MAX_W = 16;
  // REG_DISARM
  localparam int unsigned DISARM_GO_LSB = 0;
  localparam int unsigned DISARM_GO_W = 1;
  // REG_IRQ_ENABLE, REG_IRQ_PENDING: the frame's causes and TRIGGER
  localparam int unsigned TC_NUM_IRQ = 6;
  localparam int unsigned IRQ_LSB = 0;
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_TRIGGER = 5;
  // REG_STATUS, above the frame's bits
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_STATE_W = 2;
  localparam int unsigned STATUS_SYNC_VALID_LSB = 11;
  localparam int unsigned STATUS_SYNC_VALID_W = 1;
  localparam int unsigned STATUS_STOP_CAUSE_LSB = 12;
  localparam int unsigned STATUS_STOP_CAUSE_W = 2;
  localparam int unsigned STATUS_WRAPPED_LSB = 14;
  localparam int unsigned STATUS_WRAPPED_W = 1;
  localparam int unsigned STATUS_DRAINING_LSB = 15;
  localparam int unsigned STATUS_DRAINING_W = 1;
  // REG_HIST_TRIG (the frame's INDEX and PLACED) and REG_SYNC_OLDEST
  localparam int unsigned HIST_TRIG_BIT_LSB = 16;
  localparam int unsigned HIST_TRIG_BIT_W = 8;
  localparam int unsigned SYNC_OLDEST_INDEX_LSB = 0;
  localparam int unsigned SYNC_OLDEST_INDEX_W = 16;
  localparam int unsigned SYNC_OLDEST_BIT_LSB = 16;
  localparam int unsigned SYNC_OLDEST_BIT_W = 8;
  localparam int unsigned SYNC_OLDEST_VALID_LSB = 31;
  localparam int unsigned SYNC_OLDEST_VALID_W = 1;
  // REG_TAIL_BITS, REG_POST_LEFT
  localparam int unsigned TAIL_BITS_LSB = 0;
  localparam int unsigned TAIL_BITS_W = 9;
  localparam int unsigned POST_LEFT_LSB = 0;
  localparam int unsigned POST_LEFT_W = 24;
  // REG_COMMIT_STATUS
  localparam int unsigned COMMIT_STATUS_REASON_W = 4;
  // REG_COMMIT_COUNT, REG_FAULT_COUNTk
  localparam int unsigned COUNT_LSB = 0;
  localparam int unsigned COUNT_W = 16;
  // REG_FAULT_STICKY, REG_FV_INFO
  localparam int unsigned FAULT_STICKY_LSB = 0;
  localparam int unsigned FAULT_STICKY_W = 2;
  localparam int unsigned FV_INFO_EVENTS_LSB = 0;
  localparam int unsigned FV_INFO_EVENTS_W = 2;
  localparam int unsigned FV_INFO_VALID_LSB = 31;
  localparam int unsigned FV_INFO_VALID_W = 1;
  // REG_SERR_ADDR
  localparam int unsigned SERR_ADDR_LSB = 0;
  localparam int unsigned SERR_ADDR_W = 16;
  // REG_FIELDf
  localparam int unsigned FIELD_WIDTH_LSB = 0;
  localparam int unsigned FIELD_WIDTH_W = 7;
  localparam int unsigned FIELD_DELTA_LSB = 8;
  localparam int unsigned FIELD_DELTA_W = 1;
  localparam int unsigned FIELD_DWIDTH_LSB = 16;
  localparam int unsigned FIELD_DWIDTH_W = 5;

  // -------------------------------------------------------------------------------------------
  // Configuration regions: staged and active copies, same layout
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CFG_SYNC_WORDS = 'h00;
  localparam int unsigned CFG_POST_COUNT = 'h01;
  localparam int unsigned CFG_CTRL = 'h02;

  localparam int unsigned SYNC_WORDS_LSB = 0;
  localparam int unsigned SYNC_WORDS_W = 16;
  localparam int unsigned POST_COUNT_LSB = 0;
  localparam int unsigned POST_COUNT_W = 32;
  localparam int unsigned CTRL_TRIG_IN_EN_LSB = 0;
  localparam int unsigned CTRL_TRIG_IN_EN_W = 1;
  localparam int unsigned CTRL_FAULT_EN_LSB = 8;
  localparam int unsigned CTRL_FAULT_EN_W = 2;

  // -------------------------------------------------------------------------------------------
  // Trace window
  // -------------------------------------------------------------------------------------------
  localparam int unsigned HIST_WINDOW_MIN_BASE = 'h1000;

  function automatic int unsigned tc_hist_base(int unsigned ring_words, int unsigned word_w);
    int unsigned window;
    window = ring_words * (word_w / 32);
    return (window > HIST_WINDOW_MIN_BASE) ? window : HIST_WINDOW_MIN_BASE;
  endfunction

  // -------------------------------------------------------------------------------------------
  // COMMIT reason codes (lowest failing code reported)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REASON_W = 4;
  localparam logic [REASON_W-1:0] REASON_NONE = 4'd0;
  localparam logic [REASON_W-1:0] REASON_SYNC_BELOW_MIN = 4'd1;
  localparam logic [REASON_W-1:0] REASON_SYNC_ABOVE_MAX = 4'd2;
  localparam logic [REASON_W-1:0] REASON_POST_ABOVE_MAX = 4'd3;

endpackage
