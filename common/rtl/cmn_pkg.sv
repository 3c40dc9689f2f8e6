// cmn_pkg: definitions shared by the common pieces of the project's instruments: the default
// register port structs, slave error causes, commit and history states.

package cmn_pkg;

  localparam int unsigned CMN_ADDR_W = 16;
  localparam int unsigned CMN_DATA_W = 32;
  localparam int unsigned CMN_ID_W = 4;
  localparam int unsigned CMN_EVT_W = 16;  // saturating event counters
  localparam int unsigned CMN_TIME_W = 64;

  // Register port request and response (defaults of the type parameters).
  typedef struct packed {
    logic                  req;
    logic                  we;
    logic [CMN_ADDR_W-1:0] addr;
    logic [CMN_DATA_W-1:0] wdata;
    logic [CMN_ID_W-1:0]   id;
  } cmn_slv_req_t;

  typedef struct packed {
    logic                  rvalid;
    logic [CMN_DATA_W-1:0] rdata;
    logic [CMN_ID_W-1:0]   id;
    logic                  err;
  } cmn_slv_rsp_t;

  // Slave error causes, in the register map's encoding.
  typedef enum logic [2:0] {
    CMN_SERR_NONE             = 3'd0,
    CMN_SERR_RD_UNMAPPED      = 3'd1,
    CMN_SERR_RD_HIST_RUNNING  = 3'd2,
    CMN_SERR_RD_HIST_RANGE    = 3'd3,
    CMN_SERR_WR_UNMAPPED      = 3'd4,
    CMN_SERR_WR_READ_ONLY     = 3'd5,
    CMN_SERR_WR_STAGED_LOCKED = 3'd6,
    CMN_SERR_WR_BAD_COMMAND   = 3'd7
  } cmn_serr_e;

  // Commit state of a configuration shadow.
  typedef enum logic [2:0] {
    CMN_COMMIT_NONE      = 3'd0,
    CMN_COMMIT_PENDING   = 3'd1,
    CMN_COMMIT_LANDED    = 3'd2,
    CMN_COMMIT_REJECTED  = 3'd3,
    CMN_COMMIT_CANCELLED = 3'd4
  } cmn_commit_e;

  // History ring state.
  typedef enum logic [1:0] {
    CMN_HIST_RECORDING = 2'd0,
    CMN_HIST_POST      = 2'd1,
    CMN_HIST_FROZEN    = 2'd2
  } cmn_hist_e;

endpackage
