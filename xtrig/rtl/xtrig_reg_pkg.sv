// xtrig_reg_pkg: the cross-trigger matrix's register map on the common frame: its own fixed
// registers, the per-port and per-output arrays, the configuration layout and the log entry.

package xtrig_reg_pkg;

  localparam logic [31:0] XT_MAGIC = 32'h5854_5247;  // "XTRG"
  localparam logic [31:0] XT_VERSION = 32'h0001_0000;

  // Fixed page: the block's registers beside the common frame's.
  localparam int unsigned REG_PARAM = 'h002;
  localparam int unsigned REG_PARAM_ASYNC = 'h003;
  localparam int unsigned REG_PARAM_LOG = 'h004;
  localparam int unsigned REG_PARAM_LOG_BASE = 'h005;
  localparam int unsigned REG_SW_PULSE = 'h013;
  localparam int unsigned REG_FAULT_STICKY = 'h02A;
  localparam int unsigned REG_FV_INFO = 'h02B;
  localparam int unsigned REG_FV_TIME = 'h02C;
  localparam int unsigned REG_FV_TIME_HI = 'h02D;
  localparam int unsigned REG_ONESHOT_SPENT = 'h02E;
  localparam int unsigned REG_FIRST_VALID = 'h02F;
  localparam int unsigned REG_FIRST_TIME_HI = 'h030;
  localparam int unsigned REG_OUT_COUNT_EXT0 = 'h03C;  // + external output
  localparam int unsigned REG_IN_MERGED0 = 'h044;  // + port / 2
  localparam int unsigned REG_FIRST_TIME_LO0 = 'h050;  // + port
  localparam int unsigned REG_IN_COUNT0 = 'h060;  // + port
  localparam int unsigned REG_OUT_COUNT0 = 'h070;  // + port

  // REG_PARAM
  localparam int unsigned PARAM_PORTS_LSB = 0;
  localparam int unsigned PARAM_PORTS_W = 5;
  localparam int unsigned PARAM_CHANNELS_LSB = 8;
  localparam int unsigned PARAM_CHANNELS_W = 4;
  localparam int unsigned PARAM_EXT_IN_LSB = 16;
  localparam int unsigned PARAM_EXT_IN_W = 3;
  localparam int unsigned PARAM_EXT_OUT_LSB = 24;
  localparam int unsigned PARAM_EXT_OUT_W = 3;
  // REG_PARAM_LOG
  localparam int unsigned PARAM_LOG_DEPTH_LSB = 0;
  localparam int unsigned PARAM_LOG_DEPTH_W = 16;
  localparam int unsigned PARAM_LOG_ENTRY_WORDS_LSB = 16;
  localparam int unsigned PARAM_LOG_ENTRY_WORDS_W = 8;
  localparam int unsigned PARAM_LOG_CODES_LSB = 24;
  localparam int unsigned PARAM_LOG_CODES_W = 4;
  // REG_STATUS: the block's bits above the frame's
  localparam int unsigned STATUS_LOG_LOST_LSB = 11;
  localparam int unsigned STATUS_PORT_UP_LSB = 16;
  localparam int unsigned STATUS_PORT_UP_W = 16;
  // REG_COMMIT_STATUS reason width
  localparam int unsigned COMMIT_STATUS_REASON_W = 4;
  // REG_FV_INFO
  localparam int unsigned FV_INFO_FAULTS_LSB = 0;
  localparam int unsigned FV_INFO_FAULTS_W = 4;
  localparam int unsigned FV_INFO_VALID_LSB = 31;
  // Counter words: two 16-bit counters a word
  localparam int unsigned COUNT_LO_LSB = 0;
  localparam int unsigned COUNT_HI_LSB = 16;
  localparam int unsigned COUNT_W = 16;
  // REG_ONESHOT_SPENT
  localparam int unsigned SPENT_PORTS_LSB = 0;
  localparam int unsigned SPENT_EXT_LSB = 16;
  // REG_IRQ_ENABLE / PENDING width
  localparam int unsigned IRQ_W = 6;

  // Configuration region offsets (staged at REG_CFG_STAGED_BASE, active at
  // REG_CFG_ACTIVE_BASE)
  localparam int unsigned CFG_CTRL = 'h00;
  localparam int unsigned CFG_EXT_FILTER = 'h01;
  localparam int unsigned CFG_IN_MAP0 = 'h10;  // + port
  localparam int unsigned CFG_EXT_CFG0 = 'h20;  // + external input
  localparam int unsigned CFG_OUT_CFG0 = 'h30;  // + port
  localparam int unsigned CFG_OUT_EXT_CFG0 = 'h40;  // + external output
  // CFG_CTRL
  localparam int unsigned CTRL_FAULT_EN_LSB = 0;
  localparam int unsigned CTRL_FAULT_EN_W = 4;
  localparam int unsigned CTRL_GATE_LSB = 8;
  localparam int unsigned CTRL_LOG_FREEZE_LSB = 16;
  localparam int unsigned CTRL_LOG_FREEZE_W = 8;
  // CFG_EXT_FILTER
  localparam int unsigned EXT_FILTER_LSB = 0;
  localparam int unsigned EXT_FILTER_W = 8;
  // CFG_IN_MAP
  localparam int unsigned IN_TRIG_LSB = 0;
  localparam int unsigned IN_FAULT_LSB = 8;
  // CFG_EXT_CFG
  localparam int unsigned EXT_MAP_LSB = 0;
  localparam int unsigned EXT_RISE_LSB = 16;
  localparam int unsigned EXT_FALL_LSB = 17;
  // CFG_OUT_CFG
  localparam int unsigned OUT_DELAY_LSB = 0;
  localparam int unsigned OUT_DELAY_W = 9;
  localparam int unsigned OUT_ONESHOT_LSB = 12;
  localparam int unsigned OUT_MAP_LSB = 16;
  // Channel fields are eight bits wide.
  localparam int unsigned CHANS_W = 8;

  // Log entry words
  localparam int unsigned ENTRY_TIME_LO = 0;
  localparam int unsigned ENTRY_TIME_HI = 1;
  localparam int unsigned ENTRY_KINDS = 2;  // TRIG [15:0], FAULT [31:16]
  localparam int unsigned ENTRY_KINDS_FAULT_LSB = 16;
  localparam int unsigned ENTRY_SOURCES = 3;  // EXT [3:0], SW [15:8], CHAN [23:16]
  localparam int unsigned ENTRY_EXT_LSB = 0;
  localparam int unsigned ENTRY_SW_LSB = 8;
  localparam int unsigned ENTRY_CHAN_LSB = 16;
  localparam int unsigned ENTRY_MERGED0 = 4;  // port k: word 4 + k / 4, bits 8 * (k % 4)

endpackage
