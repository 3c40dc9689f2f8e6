// snap_pkg: shared definitions of the state snapshot chain: defaults, the chain control token,
// the segment tables, the header word, fault and reason codes, the configuration struct and
// the violation record. The specification (doc/snap/) is the reference for every value.

package snap_pkg;

  // ---------------------------------------------------------------------------------------------
  // Defaults and limits
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SNAP_SEGMENTS = 16;
  localparam int unsigned SNAP_CHAIN_W = 8;
  localparam int unsigned SNAP_SEG_W = 64;
  localparam int unsigned SNAP_DEF_WORDS = 1024;
  localparam int unsigned SNAP_MAX_SEGMENTS = 32;
  localparam int unsigned SNAP_MAX_SEG_W = 512;
  localparam int unsigned SNAP_MAX_CHAIN_W = 32;
  localparam int unsigned SNAP_SEGW_W = 10;  // a segment width, 1..512
  localparam int unsigned SNAP_ID_W = 8;
  localparam int unsigned SNAP_CNT_W = 5;  // capture countdown, 0..SEGMENTS-1
  localparam int unsigned SNAP_LANES_LOG2_W = 3;
  localparam int unsigned SNAP_SEG_IDX_W = 5;
  localparam int unsigned SNAP_LINE_WORDS = 4;  // 128-bit memory lines
  localparam int unsigned SNAP_PWORDS_W = 12;  // payload words of a snapshot
  localparam int unsigned SNAP_LINES_W = 8;  // lines of a slot
  localparam int unsigned SNAP_BEATS_W = 16;  // beats of a dump
  localparam int unsigned SNAP_LEN_W = 7;  // length found by the chain test
  localparam int unsigned SNAP_TEST_TIMEOUT = 80;  // cycles after the first test token
  localparam int unsigned SNAP_ABANDON_SLACK = 80;  // cycles past B before a dump is abandoned
  localparam logic [7:0] SNAP_HDR_MARKER = 8'h5A;

  // Segment tables: entry i for segment i; entries at and above SEGMENTS are ignored.
  typedef logic [SNAP_MAX_SEGMENTS-1:0][SNAP_SEGW_W-1:0] snap_w_tab_t;
  typedef logic [SNAP_MAX_SEGMENTS-1:0][SNAP_ID_W-1:0] snap_id_tab_t;

  // ---------------------------------------------------------------------------------------------
  // Chain control token
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SNAP_MODE_SELECT = 2'd0,
    SNAP_MODE_DUMP   = 2'd1,
    SNAP_MODE_TEST   = 2'd2,
    SNAP_MODE_NONE   = 2'd3
  } snap_mode_e;

  typedef struct packed {
    snap_mode_e                   mode;
    logic                         shift;
    logic                         cap;
    logic [SNAP_CNT_W-1:0]        cnt;
    logic [SNAP_LANES_LOG2_W-1:0] lanes_log2;
  } snap_ctl_t;

  // ---------------------------------------------------------------------------------------------
  // Trigger sources, fault codes, reason codes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SNAP_NUM_SRC = 3;
  localparam logic [1:0] SNAP_SRC_TRIG_IN = 2'd0;
  localparam logic [1:0] SNAP_SRC_SOFTWARE = 2'd1;
  localparam logic [1:0] SNAP_SRC_PERIODIC = 2'd2;

  localparam int unsigned SNAP_NUM_FAULTS = 4;
  localparam int unsigned SF_CHAIN_BROKEN = 0;
  localparam int unsigned SF_CHAIN_LENGTH = 1;
  localparam int unsigned SF_TRIG_MISSED = 2;
  localparam int unsigned SF_TRIG_FULL = 3;

  localparam int unsigned SNAP_REASON_W = 3;
  localparam int unsigned SNAP_NUM_REASONS = 4;  // NONE included
  localparam logic [SNAP_REASON_W-1:0] SNAP_REASON_NONE = 3'd0;
  localparam logic [SNAP_REASON_W-1:0] SNAP_REASON_SELECT_EMPTY = 3'd1;
  localparam logic [SNAP_REASON_W-1:0] SNAP_REASON_CHAIN_W_BAD = 3'd2;
  localparam logic [SNAP_REASON_W-1:0] SNAP_REASON_PERIOD_ZERO = 3'd3;

  // ---------------------------------------------------------------------------------------------
  // Configuration struct (one, staged and active) and the first-violation record
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [SNAP_NUM_FAULTS-1:0] fault_en;
    logic                       trig_in_en;
    logic                       periodic_en;
    logic                       stop_when_full;
    logic [5:0]                 chain_w;
    logic [31:0]                mask;
    logic [31:0]                period;
  } snap_cfg_t;

  typedef struct packed {
    logic [1:0]                code;
    logic [SNAP_SEG_IDX_W-1:0] seg;
    logic [15:0]               pos;
    logic [31:0]               seen;
  } snap_viol_t;

  // Geometry of a selection: payload words, lines of a slot, beats of a dump.
  typedef struct packed {
    logic [SNAP_PWORDS_W-1:0]     pwords;
    logic [SNAP_LINES_W-1:0]      lines;
    logic [SNAP_BEATS_W-1:0]      beats;
    logic [SNAP_LANES_LOG2_W-1:0] lanes_log2;
  } snap_geom_t;

  // ---------------------------------------------------------------------------------------------
  // Functions of the tables, the same in the model
  // ---------------------------------------------------------------------------------------------
  function automatic snap_w_tab_t snap_uniform_w(logic [SNAP_SEGW_W-1:0] width);
    snap_w_tab_t table_w;
    for (int idx = 0; idx < SNAP_MAX_SEGMENTS; idx++) begin
      table_w[idx] = width;
    end
    return table_w;
  endfunction

  function automatic snap_id_tab_t snap_default_ids();
    snap_id_tab_t table_id;
    for (int idx = 0; idx < SNAP_MAX_SEGMENTS; idx++) begin
      table_id[idx] = SNAP_ID_W'(idx);
    end
    return table_id;
  endfunction

  // Words of a segment's record: the header word and ceil(width / 32) data words.
  function automatic int unsigned snap_rec_words(int unsigned width);
    return 1 + (width + 31) / 32;
  endfunction

  function automatic logic [31:0] snap_header(logic [SNAP_ID_W-1:0] seg_id,
                                              logic [SNAP_SEGW_W-1:0] seg_w);
    return {SNAP_HDR_MARKER, 6'd0, seg_w, seg_id};
  endfunction

  // Total width of the first `segments` entries.
  function automatic int unsigned snap_total_w(snap_w_tab_t table_w, int unsigned segments);
    int unsigned total;
    total = 0;
    for (int idx = 0; idx < SNAP_MAX_SEGMENTS; idx++) begin
      if (idx < segments) begin
        total += int'(table_w[idx]);
      end
    end
    return total;
  endfunction

  // Bit offset of segment `seg` in the top's data_i.
  function automatic int unsigned snap_offset(snap_w_tab_t table_w, int unsigned seg);
    int unsigned offset;
    offset = 0;
    for (int idx = 0; idx < SNAP_MAX_SEGMENTS; idx++) begin
      if (idx < seg) begin
        offset += int'(table_w[idx]);
      end
    end
    return offset;
  endfunction

  // Lines of a slot holding every one of `segments` segments (the reset selection).
  function automatic int unsigned snap_full_lines(snap_w_tab_t table_w, int unsigned segments);
    int unsigned words;
    words = 0;
    for (int idx = 0; idx < SNAP_MAX_SEGMENTS; idx++) begin
      if (idx < segments) begin
        words += snap_rec_words(int'(table_w[idx]));
      end
    end
    return 1 + (words + 3) / 4;
  endfunction

  // First width entry below `segments` outside 1..512, or -1 when all are legal.
  function automatic int snap_bad_width(snap_w_tab_t table_w, int unsigned segments);
    int bad;
    bad = -1;
    for (int idx = SNAP_MAX_SEGMENTS - 1; idx >= 0; idx--) begin
      if (idx < int'(segments) && (int'(table_w[idx]) < 1 || int'(table_w[idx]) > SNAP_MAX_SEG_W)) begin
        bad = idx;
      end
    end
    return bad;
  endfunction

  function automatic snap_cfg_t snap_cfg_reset(int unsigned segments, logic [5:0] chain_w);
    snap_cfg_t cfg;
    cfg.fault_en       = '1;
    cfg.trig_in_en     = 1'b1;
    cfg.periodic_en    = 1'b0;
    cfg.stop_when_full = 1'b0;
    cfg.chain_w        = chain_w;
    cfg.mask           = (segments >= 32) ? 32'hFFFF_FFFF : ((32'd1 << segments) - 32'd1);
    cfg.period         = 32'h0001_0000;
    return cfg;
  endfunction

endpackage
