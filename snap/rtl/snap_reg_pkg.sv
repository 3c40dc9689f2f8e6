// snap_reg_pkg: register map of the state snapshot chain beyond the common frame (cmn_reg_pkg):
// addresses, field positions (<REGISTER>_<FIELD>_LSB and _W) and configuration offsets. The
// specification's register map (doc/snap/registers.rst) is the reference.

package snap_reg_pkg;

  localparam logic [31:0] SNAP_MAGIC = 32'h534E_4150;
  localparam logic [31:0] SNAP_VERSION = 32'h0001_0000;
  localparam int unsigned SNAP_NUM_IRQ = 7;

  // -------------------------------------------------------------------------------------------
  // Fixed registers of this map (low page 0x000-0x07F; the frame's are in cmn_reg_pkg)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REG_PARAM = 'h002;
  localparam int unsigned REG_PARAM_WORDS = 'h003;
  localparam int unsigned REG_PARAM_MEM_BASE = 'h004;
  localparam int unsigned REG_PARAM_CODES = 'h005;
  localparam int unsigned REG_CHAIN_TEST = 'h013;
  localparam int unsigned REG_FAULT_STICKY = 'h030;
  localparam int unsigned REG_FV_INFO = 'h031;
  localparam int unsigned REG_FV_POS = 'h032;
  localparam int unsigned REG_FV_SEEN = 'h033;
  localparam int unsigned REG_FV_TIME = 'h034;
  localparam int unsigned REG_FV_TIME_HI = 'h035;
  localparam int unsigned REG_SNAP_HELD = 'h048;
  localparam int unsigned REG_SNAP_GEOM = 'h049;
  localparam int unsigned REG_DUMP_BEATS = 'h04A;
  localparam int unsigned REG_DUMP_CYCLES = 'h04B;
  localparam int unsigned REG_CHAIN_LEN = 'h04C;
  localparam int unsigned REG_SEL_READBACK = 'h04D;
  localparam int unsigned REG_SEG_TABLE0 = 'h060;  // REG_SEG_TABLE0 + segment

  // REG_PARAM
  localparam int unsigned PARAM_SEGMENTS_LSB = 0;
  localparam int unsigned PARAM_SEGMENTS_W = 6;
  localparam int unsigned PARAM_CHAIN_W_LSB = 8;
  localparam int unsigned PARAM_CHAIN_W_W = 6;
  localparam int unsigned PARAM_CAP_LAT_LSB = 16;
  localparam int unsigned PARAM_CAP_LAT_W = 8;
  // REG_PARAM_CODES
  localparam int unsigned PARAM_CODES_FAULTS_LSB = 0;
  localparam int unsigned PARAM_CODES_FAULTS_W = 8;
  localparam int unsigned PARAM_CODES_CNT_W_LSB = 8;
  localparam int unsigned PARAM_CODES_CNT_W_W = 8;
  localparam int unsigned PARAM_CODES_REASONS_LSB = 16;
  localparam int unsigned PARAM_CODES_REASONS_W = 8;
  // REG_IRQ_ENABLE, REG_IRQ_PENDING: the frame's causes and the block's
  localparam int unsigned IRQ_LSB = 0;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned IRQ_SNAP_DONE = 1;  // the frame's HIST_FROZEN place
  localparam int unsigned IRQ_TEST_DONE = 5;
  localparam int unsigned IRQ_MEM_FULL = 6;
  // REG_STATUS: the block's bits above the frame's
  localparam int unsigned STATUS_HELD_LSB = 10;
  localparam int unsigned STATUS_RUNNING_LSB = 16;
  localparam int unsigned STATUS_SELECTING_LSB = 17;
  localparam int unsigned STATUS_TESTING_LSB = 18;
  localparam int unsigned STATUS_FULL_LSB = 19;
  localparam int unsigned STATUS_WRAPPED_LSB = 20;
  localparam int unsigned STATUS_REARM_PEND_LSB = 21;
  localparam int unsigned STATUS_TEST_PEND_LSB = 22;
  // REG_HIST_TRIG: the newest snapshot
  localparam int unsigned HIST_TRIG_LAST_LSB = 0;
  localparam int unsigned HIST_TRIG_LAST_W = 16;
  localparam int unsigned HIST_TRIG_HELD_LSB = 31;
  // REG_COMMIT_STATUS
  localparam int unsigned COMMIT_STATUS_REASON_W = 3;
  // REG_COMMIT_COUNT, REG_FAULT_COUNTk
  localparam int unsigned COUNT_LSB = 0;
  localparam int unsigned COUNT_W = 16;
  // REG_FAULT_STICKY
  localparam int unsigned FAULT_STICKY_LSB = 0;
  localparam int unsigned FAULT_STICKY_W = 4;
  // REG_FV_INFO
  localparam int unsigned FV_INFO_CODE_LSB = 0;
  localparam int unsigned FV_INFO_CODE_W = 2;
  localparam int unsigned FV_INFO_SEG_LSB = 8;
  localparam int unsigned FV_INFO_SEG_W = 5;
  localparam int unsigned FV_INFO_VALID_LSB = 31;
  // REG_FV_POS
  localparam int unsigned FV_POS_LSB = 0;
  localparam int unsigned FV_POS_W = 16;
  // REG_SERR_ADDR
  localparam int unsigned SERR_ADDR_LSB = 0;
  localparam int unsigned SERR_ADDR_W = 16;
  // REG_SNAP_HELD
  localparam int unsigned SNAP_HELD_COUNT_LSB = 0;
  localparam int unsigned SNAP_HELD_COUNT_W = 16;
  localparam int unsigned SNAP_HELD_SEQ_LSB = 16;
  localparam int unsigned SNAP_HELD_SEQ_W = 16;
  // REG_SNAP_GEOM
  localparam int unsigned SNAP_GEOM_PWORDS_LSB = 0;
  localparam int unsigned SNAP_GEOM_PWORDS_W = 12;
  localparam int unsigned SNAP_GEOM_LINES_LSB = 16;
  localparam int unsigned SNAP_GEOM_LINES_W = 8;
  // REG_DUMP_BEATS, REG_DUMP_CYCLES
  localparam int unsigned DUMP_LSB = 0;
  localparam int unsigned DUMP_W = 16;
  // REG_CHAIN_LEN
  localparam int unsigned CHAIN_LEN_LEN_LSB = 0;
  localparam int unsigned CHAIN_LEN_LEN_W = 7;
  localparam int unsigned CHAIN_LEN_RETURNED_LSB = 8;
  localparam int unsigned CHAIN_LEN_PATTERN_LSB = 9;
  localparam int unsigned CHAIN_LEN_ENDED_LSB = 31;
  // REG_SEG_TABLE
  localparam int unsigned SEG_TABLE_ID_LSB = 0;
  localparam int unsigned SEG_TABLE_ID_W = 8;
  localparam int unsigned SEG_TABLE_W_LSB = 8;
  localparam int unsigned SEG_TABLE_W_W = 10;

  // -------------------------------------------------------------------------------------------
  // Configuration region offsets and fields
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CFG_FAULT_EN = 'h00;
  localparam int unsigned CFG_CTRL = 'h01;
  localparam int unsigned CFG_SELECT = 'h02;
  localparam int unsigned CFG_PERIOD = 'h03;
  localparam int unsigned CFG_WORDS = 4;

  localparam int unsigned FAULT_EN_LSB = 0;
  localparam int unsigned FAULT_EN_W = 4;
  localparam int unsigned CTRL_TRIG_IN_EN_LSB = 0;
  localparam int unsigned CTRL_PERIODIC_EN_LSB = 1;
  localparam int unsigned CTRL_STOP_WHEN_FULL_LSB = 2;
  localparam int unsigned CTRL_CHAIN_W_LSB = 8;
  localparam int unsigned CTRL_CHAIN_W_W = 6;

  // The memory window: the larger of 0x1000 and its own size, so it is aligned to itself.
  function automatic int unsigned snap_mem_base(int unsigned snap_words);
    return (snap_words > 'h1000) ? snap_words : 'h1000;
  endfunction

endpackage
