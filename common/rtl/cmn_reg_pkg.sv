// cmn_reg_pkg: the register frame every instrument's map shares: the offsets of the fixed
// registers in the low page that have one meaning in every map, their field positions, the
// command codes and the common interrupt causes. A block's own package adds the rest.

package cmn_reg_pkg;

  // -------------------------------------------------------------------------------------------
  // Fixed registers of the frame (low page 0x000-0x07F)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned REG_MAGIC = 'h000;
  localparam int unsigned REG_VERSION = 'h001;
  localparam int unsigned REG_COMMAND = 'h010;
  localparam int unsigned REG_IRQ_ENABLE = 'h011;
  localparam int unsigned REG_IRQ_PENDING = 'h012;
  localparam int unsigned REG_STATUS = 'h020;
  localparam int unsigned REG_HIST_VALID = 'h021;
  localparam int unsigned REG_HIST_WPTR = 'h022;
  localparam int unsigned REG_HIST_TRIG = 'h023;
  localparam int unsigned REG_TIMESTAMP = 'h024;
  localparam int unsigned REG_TIMESTAMP_HI = 'h025;
  localparam int unsigned REG_TIME_LOAD_LO = 'h026;
  localparam int unsigned REG_TIME_LOAD_HI = 'h027;
  localparam int unsigned REG_COMMIT_STATUS = 'h028;
  localparam int unsigned REG_COMMIT_COUNT = 'h029;
  localparam int unsigned REG_SERR_INFO = 'h038;
  localparam int unsigned REG_SERR_ADDR = 'h039;
  localparam int unsigned REG_SERR_TIME = 'h03A;
  localparam int unsigned REG_SERR_TIME_HI = 'h03B;
  localparam int unsigned REG_FAULT_COUNT0 = 'h040;  // REG_FAULT_COUNT0 + code
  localparam int unsigned REG_FIXED_PAGE_W = 7;  // fixed registers are below 0x080

  // Configuration regions: the staged and the active copy, one layout, differing in the
  // address bit of the active base
  localparam int unsigned REG_CFG_STAGED_BASE = 'h100;
  localparam int unsigned REG_CFG_ACTIVE_BASE = 'h200;
  localparam int unsigned REG_CFG_REGION_WORDS = 'h100;

  // REG_COMMAND
  localparam int unsigned COMMAND_CODE_LSB = 0;
  localparam int unsigned COMMAND_CODE_W = 4;
  localparam logic [3:0] CMD_COMMIT = 4'd1;
  localparam logic [3:0] CMD_CANCEL = 4'd2;
  localparam logic [3:0] CMD_CLEAR = 4'd3;
  localparam logic [3:0] CMD_REARM = 4'd4;
  localparam logic [3:0] CMD_SW_TRIGGER = 4'd5;
  // REG_IRQ_ENABLE, REG_IRQ_PENDING: the causes every instrument has, from bit 0
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_HIST_FROZEN = 1;
  localparam int unsigned IRQ_COMMIT_LANDED = 2;
  localparam int unsigned IRQ_COMMIT_REJECTED = 3;
  localparam int unsigned IRQ_SLAVE_ERROR = 4;
  // REG_STATUS: the common bits; a block adds its own above them
  localparam int unsigned STATUS_HIST_STATE_LSB = 0;
  localparam int unsigned STATUS_HIST_STATE_W = 2;
  localparam int unsigned STATUS_FAULT_LSB = 8;
  localparam int unsigned STATUS_FAULT_W = 1;
  localparam int unsigned STATUS_FV_VALID_LSB = 9;
  localparam int unsigned STATUS_FV_VALID_W = 1;
  localparam int unsigned STATUS_TRIG_PLACED_LSB = 10;
  localparam int unsigned STATUS_TRIG_PLACED_W = 1;
  // REG_HIST_TRIG
  localparam int unsigned HIST_TRIG_INDEX_LSB = 0;
  localparam int unsigned HIST_TRIG_INDEX_W = 16;
  localparam int unsigned HIST_TRIG_PLACED_LSB = 31;
  localparam int unsigned HIST_TRIG_PLACED_W = 1;
  // REG_COMMIT_STATUS; the reason field's width is the block's
  localparam int unsigned COMMIT_STATUS_STATE_LSB = 0;
  localparam int unsigned COMMIT_STATUS_STATE_W = 3;
  localparam int unsigned COMMIT_STATUS_REASON_LSB = 8;
  localparam int unsigned COMMIT_STATUS_REJECT_ERR_LSB = 16;
  localparam int unsigned COMMIT_STATUS_REJECT_ERR_W = 1;
  // REG_SERR_INFO
  localparam int unsigned SERR_INFO_CAUSE_LSB = 0;
  localparam int unsigned SERR_INFO_CAUSE_W = 3;
  localparam int unsigned SERR_INFO_COUNT_LSB = 16;
  localparam int unsigned SERR_INFO_COUNT_W = 16;

endpackage
