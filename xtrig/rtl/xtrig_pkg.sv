// xtrig_pkg: definitions of the cross-trigger matrix: parameter defaults and limits, the one
// configuration struct, fault and commit-reason codes, event kinds and the log entry layout.

package xtrig_pkg;

  // Parameter defaults and the largest legal values.
  localparam int unsigned XT_PORTS = 4;
  localparam int unsigned XT_CHANNELS = 4;
  localparam int unsigned XT_EXT_IN = 1;
  localparam int unsigned XT_EXT_OUT = 1;
  localparam logic [15:0] XT_PORT_ASYNC = 16'h000C;
  localparam int unsigned XT_LOG_DEPTH = 32;
  localparam int unsigned XT_MAX_PORTS = 16;
  localparam int unsigned XT_MAX_CHANNELS = 8;
  localparam int unsigned XT_MAX_EXT = 4;
  localparam int unsigned XT_MAX_LOG_DEPTH = 64;

  // Outputs: port j is slot j, external output e is slot XT_EXT_OUT_BASE + e.
  localparam int unsigned XT_EXT_OUT_BASE = 16;
  localparam int unsigned XT_NUM_OUT = XT_EXT_OUT_BASE + XT_MAX_EXT;

  // Event kinds of a port and the crossing payload: kinds, then the merged count.
  localparam int unsigned XT_KINDS = 2;
  localparam int unsigned XT_KIND_TRIG = 0;
  localparam int unsigned XT_KIND_FAULT = 1;
  localparam int unsigned XT_MERGE_W = 8;
  localparam logic [XT_MERGE_W-1:0] XT_MERGE_MAX = '1;

  // Output delay: the field has one bit beyond the legal range so that COMMIT can reject it.
  localparam int unsigned XT_DELAY_W = 9;
  localparam int unsigned XT_TIMER_W = 8;
  localparam int unsigned XT_DELAY_MAX = 255;

  // Status bank codes.
  localparam int unsigned XT_NUM_CODES = 4;
  localparam int unsigned XT_F_LOG_FULL = 0;
  localparam int unsigned XT_F_IN_MERGED = 1;
  localparam int unsigned XT_F_OUT_MERGED = 2;
  localparam int unsigned XT_F_MERGE_SAT = 3;

  // COMMIT reasons (the lowest failing one is reported).
  localparam int unsigned XT_REASON_W = 4;
  localparam logic [XT_REASON_W-1:0] XT_R_NONE = 4'd0;
  localparam logic [XT_REASON_W-1:0] XT_R_DELAY_RANGE = 4'd1;
  localparam logic [XT_REASON_W-1:0] XT_R_CHANNEL_RANGE = 4'd2;
  localparam logic [XT_REASON_W-1:0] XT_R_LOG_FREEZE_RANGE = 4'd3;

  // Interrupt causes: the common five, then the block's own.
  localparam int unsigned XT_NUM_IRQ = 6;
  localparam int unsigned XT_IRQ_FIRST_EVENT = 5;

  // Log entry: eight 32-bit words (see the word constants of xtrig_reg_pkg).
  localparam int unsigned XT_ENTRY_WORDS = 8;
  localparam int unsigned XT_ENTRY_W = XT_ENTRY_WORDS * 32;
  localparam int unsigned XT_LOG_BASE = 'h1000;
  localparam int unsigned XT_MERGE_WORD0 = 4;  // merged counts from word 4, four ports a word

  typedef logic [XT_MAX_CHANNELS-1:0] xt_chans_t;

  // The one configuration struct, sized for the largest instance; entries that do not exist
  // at a smaller parameter set are never written and keep their reset value.
  typedef struct packed {
    logic [XT_NUM_CODES-1:0]               fault_en;
    xt_chans_t                             gate;
    logic [7:0]                            log_freeze;
    logic [7:0]                            ext_filter;
    xt_chans_t [XT_MAX_PORTS-1:0]          in_trig;
    xt_chans_t [XT_MAX_PORTS-1:0]          in_fault;
    xt_chans_t [XT_MAX_EXT-1:0]            ext_map;
    logic [XT_MAX_EXT-1:0]                 ext_rise;
    logic [XT_MAX_EXT-1:0]                 ext_fall;
    logic [XT_NUM_OUT-1:0][XT_DELAY_W-1:0] out_delay;
    logic [XT_NUM_OUT-1:0]                 out_oneshot;
    xt_chans_t [XT_NUM_OUT-1:0]            out_map;
  } xtrig_cfg_t;

  // Reset configuration: nothing routed, every fault code enabled, rising edges of the
  // external inputs, the log kept to its full depth.
  function automatic xtrig_cfg_t xt_cfg_reset(int unsigned log_depth);
    xtrig_cfg_t cfg;
    cfg            = '0;
    cfg.fault_en   = '1;
    cfg.log_freeze = 8'(log_depth - 1);
    cfg.ext_rise   = '1;
    return cfg;
  endfunction

endpackage
