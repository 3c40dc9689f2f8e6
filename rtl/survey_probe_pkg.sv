// survey_probe_pkg: shared definitions of the survey-probe assertion and trace instrument.
// Defaults, port structs, the configuration struct, fault codes, the trace record layout,
// status bundles and the register map. The specification (doc/) is the reference for every value.

package survey_probe_pkg;

  // ---------------------------------------------------------------------------------------------
  // Default parameters. ADDR_W, DATA_W, ID_W, TRIG_STAGES and CNT_W size the structs below, so an
  // instance must use these values for them (the modules check it at elaboration).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SP_ADDR_W = 16;
  localparam int unsigned SP_DATA_W = 32;
  localparam int unsigned SP_ID_W = 3;
  localparam int unsigned SP_OUTSTANDING = 8;
  localparam int unsigned SP_WR_TRACK = 8;
  localparam int unsigned SP_TRACE_DEPTH = 1024;
  localparam int unsigned SP_TRIG_STAGES = 4;
  localparam int unsigned SP_MAX_GNT_LAT = 64;
  localparam int unsigned SP_CNT_W = 16;
  localparam bit SP_AUTO_ARM = 1'b1;

  // Widths derived from the defaults.
  localparam int unsigned SP_NUM_FAULTS = 6;
  localparam int unsigned SP_NUM_CTRL = 7;
  localparam int unsigned SP_STAGE_W = (SP_TRIG_STAGES > 1) ? $clog2(SP_TRIG_STAGES) : 1;
  localparam int unsigned SP_EVT_W = 16;  // saturating event counters
  localparam int unsigned SP_POS_W = 16;  // trace positions and counts in status
  localparam int unsigned SP_REG_W = 32;  // register width on the slave port
  localparam int unsigned SP_TIME_W = 64;  // the time base and every time taken from it
  localparam int unsigned SP_AGE_W = 8;  // history age in the first-fault record (WR_TRACK <= 256)

  // Trace record: fixed fields, then the timestamp fills the record to a whole number of words.
  localparam int unsigned SP_REC_FIXED_W = 4 + SP_ADDR_W + 2 * SP_DATA_W + 2 * SP_ID_W
                                           + SP_NUM_FAULTS + 1 + SP_STAGE_W + 1;
  localparam int unsigned SP_REC_MIN_TS_W = 16;
  localparam int unsigned SP_RECORD_WORDS_RAW =
      (SP_REC_FIXED_W + SP_REC_MIN_TS_W + SP_DATA_W - 1) / SP_DATA_W;
  localparam int unsigned SP_RECORD_WORDS = 1 << $clog2(SP_RECORD_WORDS_RAW);
  localparam int unsigned SP_REC_W = SP_RECORD_WORDS * SP_DATA_W;
  localparam int unsigned SP_TS_W = SP_REC_W - SP_REC_FIXED_W;

  // ---------------------------------------------------------------------------------------------
  // Port structs (defaults of the type parameters)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 req;
    logic                 we;
    logic [SP_ADDR_W-1:0] addr;
    logic [SP_DATA_W-1:0] wdata;
    logic [SP_ID_W-1:0]   id;
  } mon_req_t;

  typedef struct packed {
    logic                 rvalid;
    logic [SP_DATA_W-1:0] rdata;
    logic [SP_ID_W-1:0]   id;
  } mon_rsp_t;

  typedef struct packed {
    logic                 req;
    logic                 we;
    logic [SP_ADDR_W-1:0] addr;
    logic [SP_DATA_W-1:0] wdata;
    logic [SP_ID_W-1:0]   id;
  } slv_req_t;

  typedef struct packed {
    logic                 rvalid;
    logic [SP_DATA_W-1:0] rdata;
    logic [SP_ID_W-1:0]   id;
    logic                 err;
  } slv_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------------------------
  // Fault vector bit positions.
  localparam int unsigned FAULT_REQ_UNSTABLE = 0;
  localparam int unsigned FAULT_ORPHAN_RSP = 1;
  localparam int unsigned FAULT_ID_REUSE = 2;
  localparam int unsigned FAULT_GNT_TIMEOUT = 3;
  localparam int unsigned FAULT_RAW_MISMATCH = 4;
  localparam int unsigned FAULT_OUTSTANDING_OVF = 5;

  // Comparator control-bit positions.
  localparam int unsigned CTRL_REQ = 0;
  localparam int unsigned CTRL_WE = 1;
  localparam int unsigned CTRL_GNT = 2;
  localparam int unsigned CTRL_RVALID = 3;
  localparam int unsigned CTRL_HANDSHAKE = 4;
  localparam int unsigned CTRL_WIN = 5;
  localparam int unsigned CTRL_TRIG_IN = 6;

  typedef enum logic [1:0] {
    CAPMODE_ALL    = 2'd0,
    CAPMODE_ACTIVE = 2'd1,
    CAPMODE_WINDOW = 2'd2,
    CAPMODE_RSVD   = 2'd3
  } capture_mode_e;

  typedef enum logic [1:0] {
    CAP_IDLE = 2'd0,
    CAP_PRE  = 2'd1,
    CAP_POST = 2'd2,
    CAP_DONE = 2'd3
  } capture_state_e;

  typedef enum logic [2:0] {
    COMMIT_NONE      = 3'd0,
    COMMIT_PENDING   = 3'd1,
    COMMIT_LANDED    = 3'd2,
    COMMIT_REJECTED  = 3'd3,
    COMMIT_CANCELLED = 3'd4
  } commit_state_e;

  typedef enum logic [3:0] {
    REASON_NONE                = 4'd0,
    REASON_PRE_ABOVE_DEPTH     = 4'd1,
    REASON_STAGES_ZERO         = 4'd2,
    REASON_STAGES_ABOVE_MAX    = 4'd3,
    REASON_GNT_LIMIT_ZERO      = 4'd4,
    REASON_GNT_LIMIT_ABOVE_MAX = 4'd5,
    REASON_CAPTURE_MODE_BAD    = 4'd6
  } cfg_reason_e;

  // Command codes written to REG_COMMAND[3:0].
  localparam logic [3:0] CMD_ARM = 4'd1;
  localparam logic [3:0] CMD_DISARM = 4'd2;
  localparam logic [3:0] CMD_COMMIT = 4'd3;
  localparam logic [3:0] CMD_CANCEL = 4'd4;
  localparam logic [3:0] CMD_SW_TRIGGER = 4'd5;
  localparam logic [3:0] CMD_CLEAR = 4'd6;

  // Interrupt cause bit positions.
  localparam int unsigned SP_NUM_IRQ = 6;
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_TRIGGER = 1;
  localparam int unsigned IRQ_CAPTURE_DONE = 2;
  localparam int unsigned IRQ_COMMIT_LANDED = 3;
  localparam int unsigned IRQ_COMMIT_REJECTED = 4;
  localparam int unsigned IRQ_SLAVE_ERROR = 5;

  typedef enum logic [2:0] {
    SERR_NONE             = 3'd0,
    SERR_RD_UNMAPPED      = 3'd1,
    SERR_RD_TRACE_RUNNING = 3'd2,
    SERR_RD_TRACE_RANGE   = 3'd3,
    SERR_WR_UNMAPPED      = 3'd4,
    SERR_WR_READ_ONLY     = 3'd5,
    SERR_WR_STAGED_LOCKED = 3'd6,
    SERR_WR_BAD_COMMAND   = 3'd7
  } slave_err_e;

  // ---------------------------------------------------------------------------------------------
  // The configuration struct
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [SP_NUM_CTRL-1:0]   ctrl_mask;
    logic [SP_NUM_CTRL-1:0]   ctrl_value;
    logic [SP_ADDR_W-1:0]     addr_mask;
    logic [SP_ADDR_W-1:0]     addr_value;
    logic [SP_DATA_W-1:0]     data_mask;
    logic [SP_DATA_W-1:0]     data_value;
    logic [SP_ID_W-1:0]       id_mask;
    logic [SP_ID_W-1:0]       id_value;
    logic                     rsp_sel;
    logic [SP_NUM_FAULTS-1:0] fault_mask;
    logic                     invert;
    logic                     consecutive;
    logic [SP_CNT_W-1:0]      repeat_count;
    logic [SP_CNT_W-1:0]      timeout;
  } stage_cfg_t;

  typedef struct packed {
    stage_cfg_t [SP_TRIG_STAGES-1:0] stage;
    logic [3:0]                      stage_count;
    logic [15:0]                     pre_count;
    logic [15:0]                     gnt_limit;
    logic [SP_ADDR_W-1:0]            win_lo;
    logic [SP_ADDR_W-1:0]            win_hi;
    logic [SP_NUM_FAULTS-1:0]        fault_en;
    logic                            raw_win_only;
    capture_mode_e                   capture_mode;
  } cfg_t;

  // Reset value of both copies: trigger on any fault, half the ring before the trigger. The
  // arguments are the instance's MAX_GNT_LAT and TRACE_DEPTH, narrowed to the fields' widths.
  function automatic cfg_t sp_cfg_default(logic [15:0] max_gnt_lat, logic [16:0] trace_depth);
    cfg_t cfg;
    cfg = '0;
    for (int stage_idx = 0; stage_idx < SP_TRIG_STAGES; stage_idx++) begin
      cfg.stage[stage_idx].repeat_count = SP_CNT_W'(1);
    end
    cfg.stage[0].fault_mask = '1;
    cfg.stage_count = 4'd1;
    cfg.pre_count = 16'(trace_depth / 17'd2);
    cfg.gnt_limit = max_gnt_lat;
    cfg.win_lo = '0;
    cfg.win_hi = '1;
    cfg.fault_en = '1;
    cfg.raw_win_only = 1'b0;
    cfg.capture_mode = CAPMODE_ALL;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Internal records and status bundles
  // ---------------------------------------------------------------------------------------------
  // Tap record: the registered watched port of one cycle plus its window bits (stage E input).
  typedef struct packed {
    logic                 req;
    logic                 we;
    logic                 gnt;
    logic                 rvalid;
    logic [SP_ADDR_W-1:0] addr;
    logic [SP_DATA_W-1:0] wdata;
    logic [SP_ID_W-1:0]   id;
    logic [SP_DATA_W-1:0] rdata;
    logic [SP_ID_W-1:0]   rsp_id;
    logic                 ext_trig;
    logic                 win_req;
    logic                 win_rsp;
    logic                 win;
  } tap_t;

  // Trace record, most significant field first; word 0 of a record is bits [31:0].
  typedef struct packed {
    logic [SP_TS_W-1:0]       ts;
    logic                     win;
    logic [SP_STAGE_W-1:0]    stage;
    logic                     trig;
    logic [SP_NUM_FAULTS-1:0] fault;
    logic [SP_ID_W-1:0]       rsp_id;
    logic [SP_DATA_W-1:0]     rdata;
    logic [SP_ID_W-1:0]       id;
    logic [SP_DATA_W-1:0]     wdata;
    logic [SP_ADDR_W-1:0]     addr;
    logic                     rvalid;
    logic                     gnt;
    logic                     we;
    logic                     req;
  } rec_t;

  // First-fault record: the context of both channels in the first faulting cycle. The entry
  // fields (rd_addr, exp_data, age) are those of the outstanding read the response hit.
  typedef struct packed {
    logic                     valid;
    logic [SP_NUM_FAULTS-1:0] fault;
    logic [SP_TIME_W-1:0]     ts;
    logic [SP_ID_W-1:0]       req_id;
    logic [SP_ID_W-1:0]       rsp_id;
    logic [SP_ADDR_W-1:0]     addr;
    logic                     rsp_valid;
    logic                     rsp_hit;
    logic                     rsp_exp;
    logic [SP_ADDR_W-1:0]     rd_addr;
    logic [SP_DATA_W-1:0]     rdata;
    logic [SP_DATA_W-1:0]     exp_data;
    logic [SP_AGE_W-1:0]      age;
  } first_fault_t;

  typedef struct packed {
    logic [SP_NUM_FAULTS-1:0]               sticky;
    logic [SP_NUM_FAULTS-1:0][SP_EVT_W-1:0] count;
    first_fault_t                           first;
  } bank_status_t;

  typedef struct packed {
    logic [SP_STAGE_W-1:0] stage;
    logic [SP_EVT_W-1:0]   trig_count;
    logic [SP_TIME_W-1:0]  trig_ts;
  } seq_status_t;

  typedef struct packed {
    capture_state_e      state;
    logic [SP_POS_W-1:0] valid_count;
    logic [SP_POS_W-1:0] oldest;
    logic [SP_POS_W-1:0] wptr;
    logic [SP_POS_W-1:0] trig_index;
    logic                triggered;
  } buf_status_t;

  typedef struct packed {
    commit_state_e       state;
    cfg_reason_e         reason;
    logic                reject_err;
    logic                pending;
    logic [SP_EVT_W-1:0] land_count;
  } commit_status_t;

  // ---------------------------------------------------------------------------------------------
  // Register map (word addresses on the slave port)
  // ---------------------------------------------------------------------------------------------
  localparam logic [31:0] SP_MAGIC = 32'h5350_5242;
  localparam logic [31:0] SP_VERSION = 32'h0001_0000;

  localparam int unsigned REG_MAGIC = 'h000;
  localparam int unsigned REG_VERSION = 'h001;
  localparam int unsigned REG_PARAM_WIDTHS = 'h002;
  localparam int unsigned REG_PARAM_COUNTS = 'h003;
  localparam int unsigned REG_PARAM_DEPTH = 'h004;
  localparam int unsigned REG_PARAM_GNT = 'h005;
  localparam int unsigned REG_PARAM_TRACE_BASE = 'h006;

  localparam int unsigned REG_COMMAND = 'h010;
  localparam int unsigned REG_IRQ_ENABLE = 'h011;
  localparam int unsigned REG_IRQ_PENDING = 'h012;

  localparam int unsigned REG_CAPTURE = 'h020;
  localparam int unsigned REG_TRACE_VALID = 'h021;
  localparam int unsigned REG_TRACE_OLDEST = 'h022;
  localparam int unsigned REG_TRACE_TRIG = 'h023;
  localparam int unsigned REG_TRACE_WPTR = 'h024;
  localparam int unsigned REG_TIMESTAMP = 'h025;
  localparam int unsigned REG_TRIG_COUNT = 'h026;
  localparam int unsigned REG_TRIG_TS = 'h027;
  localparam int unsigned REG_COMMIT_STATUS = 'h028;
  localparam int unsigned REG_COMMIT_COUNT = 'h029;
  localparam int unsigned REG_TIMESTAMP_HI = 'h02A;
  localparam int unsigned REG_TIME_LOAD_LO = 'h02B;
  localparam int unsigned REG_TIME_LOAD_HI = 'h02C;
  localparam int unsigned REG_TRIG_TS_HI = 'h02D;

  localparam int unsigned REG_FAULT_STICKY = 'h030;
  localparam int unsigned REG_FF_INFO = 'h031;
  localparam int unsigned REG_FF_TS = 'h032;
  localparam int unsigned REG_FF_ID = 'h033;
  localparam int unsigned REG_FF_ADDR = 'h034;
  localparam int unsigned REG_FF_TS_HI = 'h035;
  localparam int unsigned REG_FF_RSP_INFO = 'h036;
  localparam int unsigned REG_FF_RD_ADDR = 'h037;
  localparam int unsigned REG_FAULT_COUNT0 = 'h038;  // one word per fault, in fault-code order
  localparam int unsigned REG_FF_RDATA = 'h03E;
  localparam int unsigned REG_FF_EXP_DATA = 'h03F;

  localparam int unsigned REG_SERR_INFO = 'h040;
  localparam int unsigned REG_SERR_ADDR = 'h041;
  localparam int unsigned REG_SERR_TS = 'h042;
  localparam int unsigned REG_SERR_TS_HI = 'h043;

  localparam int unsigned REG_CFG_STAGED_BASE = 'h100;
  localparam int unsigned REG_CFG_ACTIVE_BASE = 'h200;
  localparam int unsigned REG_CFG_REGION_WORDS = 'h100;

  // Offsets inside a configuration region.
  localparam int unsigned CFG_CTRL = 'h00;
  localparam int unsigned CFG_PRE_COUNT = 'h01;
  localparam int unsigned CFG_GNT_LIMIT = 'h02;
  localparam int unsigned CFG_WIN_LO = 'h03;
  localparam int unsigned CFG_WIN_HI = 'h04;
  localparam int unsigned CFG_STAGE_BASE = 'h10;
  localparam int unsigned CFG_STAGE_STRIDE = 'h10;
  // Offsets inside one stage's block.
  localparam int unsigned STG_CTRL = 'h0;
  localparam int unsigned STG_REPEAT = 'h1;
  localparam int unsigned STG_TIMEOUT = 'h2;
  localparam int unsigned STG_ADDR_MASK = 'h3;
  localparam int unsigned STG_ADDR_VALUE = 'h4;
  localparam int unsigned STG_DATA_MASK = 'h5;
  localparam int unsigned STG_DATA_VALUE = 'h6;
  localparam int unsigned STG_ID = 'h7;

  // ---------------------------------------------------------------------------------------------
  // Register fields: <REGISTER>_<FIELD>_LSB and _W (doc: register map). A register with one field
  // calls it VALUE; a value narrower than its field is zero-extended into it.
  // ---------------------------------------------------------------------------------------------
  // Identification and parameters
  localparam int unsigned MAGIC_VALUE_LSB = 0;
  localparam int unsigned MAGIC_VALUE_W = 32;
  localparam int unsigned VERSION_VALUE_LSB = 0;
  localparam int unsigned VERSION_VALUE_W = 32;
  localparam int unsigned PARAM_WIDTHS_ADDR_W_LSB = 0;
  localparam int unsigned PARAM_WIDTHS_ADDR_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_DATA_W_LSB = 8;
  localparam int unsigned PARAM_WIDTHS_DATA_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_ID_W_LSB = 16;
  localparam int unsigned PARAM_WIDTHS_ID_W_W = 8;
  localparam int unsigned PARAM_WIDTHS_CNT_W_LSB = 24;
  localparam int unsigned PARAM_WIDTHS_CNT_W_W = 8;
  localparam int unsigned PARAM_COUNTS_OUTSTANDING_LSB = 0;
  localparam int unsigned PARAM_COUNTS_OUTSTANDING_W = 8;
  localparam int unsigned PARAM_COUNTS_WR_TRACK_LSB = 8;
  localparam int unsigned PARAM_COUNTS_WR_TRACK_W = 8;
  localparam int unsigned PARAM_COUNTS_TRIG_STAGES_LSB = 16;
  localparam int unsigned PARAM_COUNTS_TRIG_STAGES_W = 8;
  localparam int unsigned PARAM_COUNTS_RECORD_WORDS_LSB = 24;
  localparam int unsigned PARAM_COUNTS_RECORD_WORDS_W = 8;
  localparam int unsigned PARAM_DEPTH_VALUE_LSB = 0;
  localparam int unsigned PARAM_DEPTH_VALUE_W = 32;
  localparam int unsigned PARAM_GNT_MAX_GNT_LAT_LSB = 0;
  localparam int unsigned PARAM_GNT_MAX_GNT_LAT_W = 16;
  localparam int unsigned PARAM_GNT_AUTO_ARM_LSB = 16;
  localparam int unsigned PARAM_GNT_AUTO_ARM_W = 1;
  localparam int unsigned PARAM_GNT_TS_W_LSB = 24;
  localparam int unsigned PARAM_GNT_TS_W_W = 8;
  localparam int unsigned PARAM_TRACE_BASE_VALUE_LSB = 0;
  localparam int unsigned PARAM_TRACE_BASE_VALUE_W = 32;
  // Commands and interrupts
  localparam int unsigned COMMAND_VALUE_LSB = 0;
  localparam int unsigned COMMAND_VALUE_W = 4;
  localparam int unsigned IRQ_ENABLE_VALUE_LSB = 0;
  localparam int unsigned IRQ_ENABLE_VALUE_W = SP_NUM_IRQ;
  localparam int unsigned IRQ_PENDING_VALUE_LSB = 0;
  localparam int unsigned IRQ_PENDING_VALUE_W = SP_NUM_IRQ;
  // Status
  localparam int unsigned CAPTURE_STATE_LSB = 0;
  localparam int unsigned CAPTURE_STATE_W = 2;
  localparam int unsigned CAPTURE_STAGE_LSB = 8;
  localparam int unsigned CAPTURE_STAGE_W = 4;
  localparam int unsigned CAPTURE_TRIGGERED_LSB = 16;
  localparam int unsigned CAPTURE_TRIGGERED_W = 1;
  localparam int unsigned TRACE_VALID_VALUE_LSB = 0;
  localparam int unsigned TRACE_VALID_VALUE_W = SP_POS_W;
  localparam int unsigned TRACE_OLDEST_VALUE_LSB = 0;
  localparam int unsigned TRACE_OLDEST_VALUE_W = SP_POS_W;
  localparam int unsigned TRACE_TRIG_INDEX_LSB = 0;
  localparam int unsigned TRACE_TRIG_INDEX_W = SP_POS_W;
  localparam int unsigned TRACE_TRIG_PLACED_LSB = 31;
  localparam int unsigned TRACE_TRIG_PLACED_W = 1;
  localparam int unsigned TRACE_WPTR_VALUE_LSB = 0;
  localparam int unsigned TRACE_WPTR_VALUE_W = SP_POS_W;
  localparam int unsigned TIMESTAMP_VALUE_LSB = 0;
  localparam int unsigned TIMESTAMP_VALUE_W = 32;
  localparam int unsigned TRIG_COUNT_VALUE_LSB = 0;
  localparam int unsigned TRIG_COUNT_VALUE_W = SP_EVT_W;
  localparam int unsigned TRIG_TS_VALUE_LSB = 0;
  localparam int unsigned TRIG_TS_VALUE_W = 32;
  localparam int unsigned COMMIT_STATUS_STATE_LSB = 0;
  localparam int unsigned COMMIT_STATUS_STATE_W = 3;
  localparam int unsigned COMMIT_STATUS_REASON_LSB = 8;
  localparam int unsigned COMMIT_STATUS_REASON_W = 4;
  localparam int unsigned COMMIT_STATUS_REJECT_ERR_LSB = 16;
  localparam int unsigned COMMIT_STATUS_REJECT_ERR_W = 1;
  localparam int unsigned COMMIT_COUNT_VALUE_LSB = 0;
  localparam int unsigned COMMIT_COUNT_VALUE_W = SP_EVT_W;
  localparam int unsigned TIMESTAMP_HI_VALUE_LSB = 0;
  localparam int unsigned TIMESTAMP_HI_VALUE_W = 32;
  localparam int unsigned TIME_LOAD_LO_VALUE_LSB = 0;
  localparam int unsigned TIME_LOAD_LO_VALUE_W = 32;
  localparam int unsigned TIME_LOAD_HI_VALUE_LSB = 0;
  localparam int unsigned TIME_LOAD_HI_VALUE_W = 32;
  localparam int unsigned TRIG_TS_HI_VALUE_LSB = 0;
  localparam int unsigned TRIG_TS_HI_VALUE_W = 32;
  localparam int unsigned FAULT_STICKY_VALUE_LSB = 0;
  localparam int unsigned FAULT_STICKY_VALUE_W = SP_NUM_FAULTS;
  localparam int unsigned FF_INFO_FAULT_LSB = 0;
  localparam int unsigned FF_INFO_FAULT_W = SP_NUM_FAULTS;
  localparam int unsigned FF_INFO_VALID_LSB = 31;
  localparam int unsigned FF_INFO_VALID_W = 1;
  localparam int unsigned FF_TS_VALUE_LSB = 0;
  localparam int unsigned FF_TS_VALUE_W = 32;
  localparam int unsigned FF_ID_REQ_ID_LSB = 0;
  localparam int unsigned FF_ID_REQ_ID_W = 8;
  localparam int unsigned FF_ID_RSP_ID_LSB = 8;
  localparam int unsigned FF_ID_RSP_ID_W = 8;
  localparam int unsigned FF_ADDR_VALUE_LSB = 0;
  localparam int unsigned FF_ADDR_VALUE_W = SP_ADDR_W;
  localparam int unsigned FF_TS_HI_VALUE_LSB = 0;
  localparam int unsigned FF_TS_HI_VALUE_W = 32;
  localparam int unsigned FF_RSP_INFO_VALID_LSB = 0;
  localparam int unsigned FF_RSP_INFO_VALID_W = 1;
  localparam int unsigned FF_RSP_INFO_HIT_LSB = 1;
  localparam int unsigned FF_RSP_INFO_HIT_W = 1;
  localparam int unsigned FF_RSP_INFO_EXP_LSB = 2;
  localparam int unsigned FF_RSP_INFO_EXP_W = 1;
  localparam int unsigned FF_RSP_INFO_AGE_LSB = 8;
  localparam int unsigned FF_RSP_INFO_AGE_W = SP_AGE_W;
  localparam int unsigned FF_RD_ADDR_VALUE_LSB = 0;
  localparam int unsigned FF_RD_ADDR_VALUE_W = SP_ADDR_W;
  localparam int unsigned FAULT_COUNT_VALUE_LSB = 0;
  localparam int unsigned FAULT_COUNT_VALUE_W = SP_EVT_W;
  localparam int unsigned FF_RDATA_VALUE_LSB = 0;
  localparam int unsigned FF_RDATA_VALUE_W = SP_DATA_W;
  localparam int unsigned FF_EXP_DATA_VALUE_LSB = 0;
  localparam int unsigned FF_EXP_DATA_VALUE_W = SP_DATA_W;
  localparam int unsigned SERR_INFO_CAUSE_LSB = 0;
  localparam int unsigned SERR_INFO_CAUSE_W = 3;
  localparam int unsigned SERR_INFO_COUNT_LSB = 16;
  localparam int unsigned SERR_INFO_COUNT_W = SP_EVT_W;
  localparam int unsigned SERR_ADDR_VALUE_LSB = 0;
  localparam int unsigned SERR_ADDR_VALUE_W = SP_ADDR_W;
  localparam int unsigned SERR_TS_VALUE_LSB = 0;
  localparam int unsigned SERR_TS_VALUE_W = 32;
  localparam int unsigned SERR_TS_HI_VALUE_LSB = 0;
  localparam int unsigned SERR_TS_HI_VALUE_W = 32;
  // Configuration region
  localparam int unsigned CFG_CTRL_CAPTURE_MODE_LSB = 0;
  localparam int unsigned CFG_CTRL_CAPTURE_MODE_W = 2;
  localparam int unsigned CFG_CTRL_RAW_WIN_ONLY_LSB = 4;
  localparam int unsigned CFG_CTRL_RAW_WIN_ONLY_W = 1;
  localparam int unsigned CFG_CTRL_FAULT_EN_LSB = 8;
  localparam int unsigned CFG_CTRL_FAULT_EN_W = SP_NUM_FAULTS;
  localparam int unsigned CFG_CTRL_STAGE_COUNT_LSB = 16;
  localparam int unsigned CFG_CTRL_STAGE_COUNT_W = 4;
  localparam int unsigned CFG_PRE_COUNT_VALUE_LSB = 0;
  localparam int unsigned CFG_PRE_COUNT_VALUE_W = 16;
  localparam int unsigned CFG_GNT_LIMIT_VALUE_LSB = 0;
  localparam int unsigned CFG_GNT_LIMIT_VALUE_W = 16;
  localparam int unsigned CFG_WIN_LO_VALUE_LSB = 0;
  localparam int unsigned CFG_WIN_LO_VALUE_W = SP_ADDR_W;
  localparam int unsigned CFG_WIN_HI_VALUE_LSB = 0;
  localparam int unsigned CFG_WIN_HI_VALUE_W = SP_ADDR_W;
  // Stage block
  localparam int unsigned STG_CTRL_CTRL_MASK_LSB = 0;
  localparam int unsigned STG_CTRL_CTRL_MASK_W = SP_NUM_CTRL;
  localparam int unsigned STG_CTRL_CTRL_VALUE_LSB = 8;
  localparam int unsigned STG_CTRL_CTRL_VALUE_W = SP_NUM_CTRL;
  localparam int unsigned STG_CTRL_FAULT_MASK_LSB = 16;
  localparam int unsigned STG_CTRL_FAULT_MASK_W = SP_NUM_FAULTS;
  localparam int unsigned STG_CTRL_RSP_SEL_LSB = 24;
  localparam int unsigned STG_CTRL_RSP_SEL_W = 1;
  localparam int unsigned STG_CTRL_INVERT_LSB = 25;
  localparam int unsigned STG_CTRL_INVERT_W = 1;
  localparam int unsigned STG_CTRL_CONSECUTIVE_LSB = 26;
  localparam int unsigned STG_CTRL_CONSECUTIVE_W = 1;
  localparam int unsigned STG_REPEAT_VALUE_LSB = 0;
  localparam int unsigned STG_REPEAT_VALUE_W = SP_CNT_W;
  localparam int unsigned STG_TIMEOUT_VALUE_LSB = 0;
  localparam int unsigned STG_TIMEOUT_VALUE_W = SP_CNT_W;
  localparam int unsigned STG_ADDR_MASK_VALUE_LSB = 0;
  localparam int unsigned STG_ADDR_MASK_VALUE_W = SP_ADDR_W;
  localparam int unsigned STG_ADDR_VALUE_VALUE_LSB = 0;
  localparam int unsigned STG_ADDR_VALUE_VALUE_W = SP_ADDR_W;
  localparam int unsigned STG_DATA_MASK_VALUE_LSB = 0;
  localparam int unsigned STG_DATA_MASK_VALUE_W = SP_DATA_W;
  localparam int unsigned STG_DATA_VALUE_VALUE_LSB = 0;
  localparam int unsigned STG_DATA_VALUE_VALUE_W = SP_DATA_W;
  localparam int unsigned STG_ID_ID_MASK_LSB = 0;
  localparam int unsigned STG_ID_ID_MASK_W = SP_ID_W;
  localparam int unsigned STG_ID_ID_VALUE_LSB = 8;
  localparam int unsigned STG_ID_ID_VALUE_W = SP_ID_W;

  // The trace window starts at the first power of two at or above both 0x1000 and its own size.
  function automatic int unsigned sp_trace_base(int unsigned trace_depth);
    int unsigned window_words;
    window_words = trace_depth * SP_RECORD_WORDS;
    return (window_words > 'h1000) ? window_words : 'h1000;
  endfunction

endpackage
