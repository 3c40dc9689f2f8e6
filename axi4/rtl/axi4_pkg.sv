// axi4_pkg: shared definitions of the AXI4 protocol checker bank: defaults, the channel
// payload structs, fault codes and capacity events, the configuration struct with its reset
// value and the violation record. The specification (doc/axi4/) is the reference.

package axi4_pkg;

  // -------------------------------------------------------------------------------------------
  // Default parameters and the ranges the top accepts
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AX_ID_W = 4;
  localparam int unsigned AX_ADDR_W = 32;
  localparam int unsigned AX_DATA_W = 64;
  localparam int unsigned AX_USER_W = 0;
  localparam int unsigned AX_MAX_RD = 16;
  localparam int unsigned AX_MAX_WR = 16;
  localparam int unsigned AX_EARLY_W = 8;
  localparam int unsigned AX_HIST_DEPTH = 64;
  localparam int unsigned AX_MAX_ID_W = 8;
  localparam int unsigned AX_MAX_ADDR_W = 32;
  localparam int unsigned AX_MAX_USER_W = 32;
  localparam int unsigned AX_MAX_TRACK = 32;
  localparam int unsigned AX_MAX_EARLY = 16;
  localparam int unsigned AX_LEN_W = 8;
  localparam int unsigned AX_EVT_W = 16;  // saturating counters and limits
  localparam int unsigned AX_LANE_W = 7;  // byte lane numbers of the widest bus (1024 bits)

  // A zero USER_W keeps a 1-bit user field that the block ignores.
  localparam int unsigned AX_USER_BITS = (AX_USER_W > 0) ? AX_USER_W : 1;
  localparam int unsigned AX_STRB_W = AX_DATA_W / 8;

  // -------------------------------------------------------------------------------------------
  // Encodings of the AMBA AXI protocol specification
  // -------------------------------------------------------------------------------------------
  localparam logic [1:0] AX_BURST_FIXED = 2'b00;
  localparam logic [1:0] AX_BURST_INCR = 2'b01;
  localparam logic [1:0] AX_BURST_WRAP = 2'b10;
  localparam logic [1:0] AX_BURST_RSVD = 2'b11;
  localparam logic [1:0] AX_RESP_OKAY = 2'b00;
  localparam logic [1:0] AX_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AX_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AX_RESP_DECERR = 2'b11;

  // -------------------------------------------------------------------------------------------
  // Channel payloads at the default widths (defaults of the top's type parameters). A build
  // with other widths passes its own structs with the same field names.
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AX_ID_W-1:0]      id;
    logic [AX_ADDR_W-1:0]    addr;
    logic [AX_LEN_W-1:0]     len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [3:0]              region;
    logic [AX_USER_BITS-1:0] user;
  } axi4_aw_t;

  typedef axi4_aw_t axi4_ar_t;

  typedef struct packed {
    logic [AX_DATA_W-1:0]    data;
    logic [AX_STRB_W-1:0]    strb;
    logic                    last;
    logic [AX_USER_BITS-1:0] user;
  } axi4_w_t;

  typedef struct packed {
    logic [AX_ID_W-1:0]      id;
    logic [1:0]              resp;
    logic [AX_USER_BITS-1:0] user;
  } axi4_b_t;

  typedef struct packed {
    logic [AX_ID_W-1:0]      id;
    logic [AX_DATA_W-1:0]    data;
    logic [1:0]              resp;
    logic                    last;
    logic [AX_USER_BITS-1:0] user;
  } axi4_r_t;

  // -------------------------------------------------------------------------------------------
  // Channels, in the order of the fault codes and the record
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AX_CH_AW = 0;
  localparam int unsigned AX_CH_W = 1;
  localparam int unsigned AX_CH_B = 2;
  localparam int unsigned AX_CH_AR = 3;
  localparam int unsigned AX_CH_R = 4;
  localparam int unsigned AX_NUM_CH = 5;

  // -------------------------------------------------------------------------------------------
  // Fault codes: bit positions of the fault vector
  // -------------------------------------------------------------------------------------------
  // Handshake rules, code = AX_HS_RULES * channel + rule.
  localparam int unsigned AX_HS_VALID_DROP = 0;
  localparam int unsigned AX_HS_UNSTABLE = 1;
  localparam int unsigned AX_HS_VALID_RESET = 2;
  localparam int unsigned AX_HS_READY_WAIT = 3;
  localparam int unsigned AX_HS_RULES = 4;
  localparam int unsigned AF_HS_BASE = 0;

  // Address rules, code = AF_AW_BASE (or AF_AR_BASE) + rule.
  localparam int unsigned AX_AD_BURST_RSVD = 0;
  localparam int unsigned AX_AD_WRAP_LEN = 1;
  localparam int unsigned AX_AD_WRAP_ALIGN = 2;
  localparam int unsigned AX_AD_FIXED_LEN = 3;
  localparam int unsigned AX_AD_CROSS_4K = 4;
  localparam int unsigned AX_AD_SIZE_WIDE = 5;
  localparam int unsigned AX_AD_EXCL_LEN = 6;
  localparam int unsigned AX_AD_EXCL_BYTES = 7;
  localparam int unsigned AX_AD_EXCL_ALIGN = 8;
  localparam int unsigned AX_AD_CACHE_RSVD = 9;
  localparam int unsigned AX_AD_RULES = 10;
  localparam int unsigned AF_AW_BASE = 20;
  localparam int unsigned AF_AR_BASE = 30;

  // Write tracker, read tracker, liveness.
  localparam int unsigned AF_WLAST = 40;
  localparam int unsigned AF_WSTRB = 41;
  localparam int unsigned AF_B_NO_ADDR = 42;
  localparam int unsigned AF_B_BEFORE_LAST = 43;
  localparam int unsigned AF_B_EXOKAY = 44;
  localparam int unsigned AF_R_NO_READ = 45;
  localparam int unsigned AF_RLAST = 46;
  localparam int unsigned AF_R_EXOKAY = 47;
  localparam int unsigned AF_WR_HANG = 48;
  localparam int unsigned AF_RD_HANG = 49;
  localparam int unsigned AX_NUM_FAULTS = 50;
  localparam int unsigned AX_CODE_W = 6;

  // Local fault bits of the write and read trackers.
  localparam int unsigned AX_WT_WLAST = 0;
  localparam int unsigned AX_WT_WSTRB = 1;
  localparam int unsigned AX_WT_B_NO_ADDR = 2;
  localparam int unsigned AX_WT_B_BEFORE_LAST = 3;
  localparam int unsigned AX_WT_B_EXOKAY = 4;
  localparam int unsigned AX_WT_HANG = 5;
  localparam int unsigned AX_WT_FAULTS = 6;
  localparam int unsigned AX_RT_NO_READ = 0;
  localparam int unsigned AX_RT_RLAST = 1;
  localparam int unsigned AX_RT_EXOKAY = 2;
  localparam int unsigned AX_RT_HANG = 3;
  localparam int unsigned AX_RT_FAULTS = 4;

  // Capacity events (not faults).
  localparam int unsigned AC_WR = 0;
  localparam int unsigned AC_RD = 1;
  localparam int unsigned AC_EARLY = 2;
  localparam int unsigned AX_NUM_CAP = 3;

  // Contexts of the record, one per source of faults.
  localparam int unsigned AX_CTX_AW = 0;
  localparam int unsigned AX_CTX_W = 1;
  localparam int unsigned AX_CTX_B = 2;
  localparam int unsigned AX_CTX_AR = 3;
  localparam int unsigned AX_CTX_R = 4;
  localparam int unsigned AX_CTX_WR_HANG = 5;
  localparam int unsigned AX_CTX_RD_HANG = 6;
  // The handshake codes of W and B take the write in progress and the beat's first-VALID
  // match, which differ from the tracker codes' contexts of the same cycle.
  localparam int unsigned AX_CTX_W_HS = 7;
  localparam int unsigned AX_CTX_B_HS = 8;
  // Early beats checked together name the lowest failing beat of each code.
  localparam int unsigned AX_CTX_WSTRB = 9;
  localparam int unsigned AX_NUM_CTX = 10;

  // ID, address and beat of a violation, at the widest legal widths.
  typedef struct packed {
    logic [AX_MAX_ID_W-1:0]   id;
    logic [AX_MAX_ADDR_W-1:0] addr;
    logic [AX_LEN_W-1:0]      beat;
  } axi4_ctx_t;

  // First-violation record (the status bank adds the 64-bit time).
  typedef struct packed {
    logic [AX_CODE_W-1:0]     code;
    logic [2:0]               channel;
    logic [AX_MAX_ID_W-1:0]   id;
    logic [AX_MAX_ADDR_W-1:0] addr;
    logic [AX_LEN_W-1:0]      beat;
  } axi4_viol_t;

  // Source context and channel of each fault code.
  function automatic int unsigned axi4_code_ctx(int unsigned code);
    if (code < AF_AW_BASE) begin
      // Handshake codes: the channel's own context.
      if (code / AX_HS_RULES == AX_CH_W) begin
        return AX_CTX_W_HS;
      end else if (code / AX_HS_RULES == AX_CH_B) begin
        return AX_CTX_B_HS;
      end
      return code / AX_HS_RULES;
    end else if (code < AF_AR_BASE) begin
      return AX_CTX_AW;
    end else if (code < AF_WLAST) begin
      return AX_CTX_AR;
    end else if (code == AF_WLAST) begin
      return AX_CTX_W;
    end else if (code == AF_WSTRB) begin
      return AX_CTX_WSTRB;
    end else if (code <= AF_B_EXOKAY) begin
      return AX_CTX_B;
    end else if (code <= AF_R_EXOKAY) begin
      return AX_CTX_R;
    end else if (code == AF_WR_HANG) begin
      return AX_CTX_WR_HANG;
    end
    return AX_CTX_RD_HANG;
  endfunction

  function automatic int unsigned axi4_code_channel(int unsigned code);
    int unsigned ctx;
    ctx = axi4_code_ctx(code);
    if (ctx == AX_CTX_WR_HANG) begin
      return AX_CH_AW;
    end else if (ctx == AX_CTX_RD_HANG) begin
      return AX_CH_AR;
    end else if (ctx == AX_CTX_W_HS || ctx == AX_CTX_WSTRB) begin
      return AX_CH_W;
    end else if (ctx == AX_CTX_B_HS) begin
      return AX_CH_B;
    end
    return ctx;
  endfunction

  // Strobe summary of a W beat: the lanes of one transfer are contiguous, so the lowest and
  // highest set lane decide the strobe check.
  typedef struct packed {
    logic                 any;
    logic [AX_LANE_W-1:0] first;
    logic [AX_LANE_W-1:0] last;
  } axi4_strb_sum_t;

  // -------------------------------------------------------------------------------------------
  // Configuration: one struct, staged and active
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AX_NUM_FAULTS-1:0] fault_en;
    logic                     trig_in_en;
    logic [AX_EVT_W-1:0]      freeze_count;
    logic [AX_EVT_W-1:0]      ready_limit;
    logic [AX_EVT_W-1:0]      wr_limit;
    logic [AX_EVT_W-1:0]      rd_limit;
  } axi4_cfg_t;

  // Every code enabled, the limits at their largest, freeze half the ring after a trigger.
  function automatic axi4_cfg_t axi4_cfg_default(int unsigned hist_depth);
    axi4_cfg_t cfg;
    cfg.fault_en     = '1;
    cfg.trig_in_en   = 1'b1;
    cfg.freeze_count = AX_EVT_W'(hist_depth / 2);
    cfg.ready_limit  = '1;
    cfg.wr_limit     = '1;
    cfg.rd_limit     = '1;
    return cfg;
  endfunction

  // Commit reason codes, lowest failing reported.
  localparam int unsigned AX_REASON_W = 4;
  localparam logic [AX_REASON_W-1:0] AX_REASON_NONE = 4'd0;
  localparam logic [AX_REASON_W-1:0] AX_REASON_FREEZE_ABOVE_DEPTH = 4'd1;
  localparam logic [AX_REASON_W-1:0] AX_REASON_READY_LIMIT_ZERO = 4'd2;
  localparam logic [AX_REASON_W-1:0] AX_REASON_WR_LIMIT_ZERO = 4'd3;
  localparam logic [AX_REASON_W-1:0] AX_REASON_RD_LIMIT_ZERO = 4'd4;
  localparam int unsigned AX_NUM_REASONS = 4;

  // -------------------------------------------------------------------------------------------
  // Byte lanes: lo of beat k of a burst, in lane numbers of a bus of 2**bus_size bytes
  // -------------------------------------------------------------------------------------------
  // Window mask of the lanes that advance from beat to beat: the whole bus for INCR, the
  // wrap window (total bytes) when it is narrower than the bus for WRAP.
  function automatic logic [AX_LANE_W-1:0] axi4_wrap_mask(
      logic [1:0] burst, logic [2:0] size, logic [AX_LEN_W-1:0] len, int unsigned bus_size);
    logic [AX_LANE_W-1:0] bus_mask;
    logic [AX_LANE_W-1:0] window_mask;
    logic [15:0] total;
    bus_mask = AX_LANE_W'((1 << bus_size) - 1);
    total = ({8'd0, len} + 16'd1) << size;
    window_mask = (total >= 16'(1 << bus_size)) ? bus_mask : AX_LANE_W'(total - 16'd1);
    return (burst == AX_BURST_WRAP) ? window_mask : bus_mask;
  endfunction

  // Lane lo of the beat after the beat with lane lo `lo`.
  function automatic logic [AX_LANE_W-1:0] axi4_next_lo(
      logic [AX_LANE_W-1:0] lo, logic [1:0] burst, logic [2:0] size, logic [AX_LANE_W-1:0] wmask,
      int unsigned bus_size);
    logic [AX_LANE_W-1:0] bus_mask;
    logic [AX_LANE_W-1:0] size_mask;
    logic [AX_LANE_W-1:0] aligned;
    logic [AX_LANE_W-1:0] step;
    bus_mask = AX_LANE_W'((1 << bus_size) - 1);
    size_mask = AX_LANE_W'((1 << size) - 1);
    aligned = lo & ~size_mask;
    step = AX_LANE_W'(1 << size);
    if (burst == AX_BURST_FIXED) begin
      return lo;
    end
    return ((aligned & ~wmask) | ((aligned + step) & wmask)) & bus_mask;
  endfunction

  // Lane lo of beat k (k >= 1) straight from the address's lanes.
  function automatic logic [AX_LANE_W-1:0] axi4_beat_lo(
      logic [AX_LANE_W-1:0] lo0, logic [1:0] burst, logic [2:0] size, logic [AX_LANE_W-1:0] wmask,
      int unsigned beat, int unsigned bus_size);
    logic [AX_LANE_W-1:0] bus_mask;
    logic [AX_LANE_W-1:0] aligned;
    logic [AX_LANE_W-1:0] offset;
    bus_mask = AX_LANE_W'((1 << bus_size) - 1);
    aligned  = lo0 & ~AX_LANE_W'((1 << size) - 1);
    offset   = AX_LANE_W'(beat << size);
    if (burst == AX_BURST_FIXED || beat == 0) begin
      return lo0;
    end
    return ((aligned & ~wmask) | ((aligned + offset) & wmask)) & bus_mask;
  endfunction

  // A beat's strobe is inside its lanes [lo, lo rounded down to the size + 2**size - 1].
  function automatic logic axi4_strb_bad(axi4_strb_sum_t sum, logic [AX_LANE_W-1:0] lo,
                                         logic [2:0] size);
    logic [AX_LANE_W-1:0] hi;
    hi = lo | AX_LANE_W'((1 << size) - 1);
    return sum.any && ((sum.first < lo) || (sum.last > hi));
  endfunction

  // -------------------------------------------------------------------------------------------
  // History entry: ENTRY_WORDS words of 32 bits
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AX_ENTRY_WORDS = 8;
  localparam int unsigned HE_TIME_LO_WORD = 0;
  localparam int unsigned HE_TIME_HI_WORD = 1;
  localparam int unsigned HE_FLAGS_WORD = 2;
  localparam int unsigned HE_AW_WORD = 3;
  localparam int unsigned HE_AWADDR_WORD = 4;
  localparam int unsigned HE_AR_WORD = 5;
  localparam int unsigned HE_ARADDR_WORD = 6;
  localparam int unsigned HE_IDS_WORD = 7;
  // Flags word
  localparam int unsigned HE_FLAGS_AW_HS_LSB = 0;
  localparam int unsigned HE_FLAGS_W_HS_LSB = 1;
  localparam int unsigned HE_FLAGS_B_HS_LSB = 2;
  localparam int unsigned HE_FLAGS_AR_HS_LSB = 3;
  localparam int unsigned HE_FLAGS_R_HS_LSB = 4;
  localparam int unsigned HE_FLAGS_ARESETN_LSB = 5;
  localparam int unsigned HE_FLAGS_FAULT_LSB = 6;
  localparam int unsigned HE_FLAGS_TRIG_LSB = 7;
  localparam int unsigned HE_FLAGS_WLAST_LSB = 8;
  localparam int unsigned HE_FLAGS_W_EARLY_LSB = 9;
  localparam int unsigned HE_FLAGS_STRB_ANY_LSB = 10;
  localparam int unsigned HE_FLAGS_BRESP_LSB = 11;
  localparam int unsigned HE_FLAGS_BRESP_W = 2;
  localparam int unsigned HE_FLAGS_RRESP_LSB = 13;
  localparam int unsigned HE_FLAGS_RRESP_W = 2;
  localparam int unsigned HE_FLAGS_RLAST_LSB = 15;
  localparam int unsigned HE_FLAGS_STRB_FIRST_LSB = 16;
  localparam int unsigned HE_FLAGS_STRB_FIRST_W = 7;
  localparam int unsigned HE_FLAGS_STRB_LAST_LSB = 24;
  localparam int unsigned HE_FLAGS_STRB_LAST_W = 7;
  // AW and AR words
  localparam int unsigned HE_AX_ID_LSB = 0;
  localparam int unsigned HE_AX_ID_W = 8;
  localparam int unsigned HE_AX_LEN_LSB = 8;
  localparam int unsigned HE_AX_LEN_W = 8;
  localparam int unsigned HE_AX_SIZE_LSB = 16;
  localparam int unsigned HE_AX_SIZE_W = 3;
  localparam int unsigned HE_AX_BURST_LSB = 20;
  localparam int unsigned HE_AX_BURST_W = 2;
  localparam int unsigned HE_AX_LOCK_LSB = 24;
  localparam int unsigned HE_AX_CACHE_LSB = 28;
  localparam int unsigned HE_AX_CACHE_W = 4;
  // IDs word
  localparam int unsigned HE_IDS_BID_LSB = 0;
  localparam int unsigned HE_IDS_BID_W = 8;
  localparam int unsigned HE_IDS_RID_LSB = 8;
  localparam int unsigned HE_IDS_RID_W = 8;
  localparam int unsigned HE_IDS_W_BEAT_LSB = 16;
  localparam int unsigned HE_IDS_W_BEAT_W = 8;
  localparam int unsigned HE_IDS_R_BEAT_LSB = 24;
  localparam int unsigned HE_IDS_R_BEAT_W = 8;

  // What the history takes of each cycle besides the tap: from the write tracker.
  typedef struct packed {
    logic                early;
    axi4_strb_sum_t      strb;
    logic [AX_LEN_W-1:0] w_beat;
    logic [AX_LEN_W-1:0] r_beat;
  } axi4_hist_info_t;

endpackage
