// tcomp_pkg: definitions of the lossless trace compressor: the field table and the bounds
// derived from it, the default record, token codes and lengths, the configuration struct and
// the capture states. The specification (doc/tcomp/) is the reference for every value.

package tcomp_pkg;

  // -------------------------------------------------------------------------------------------
  // Token format
  // -------------------------------------------------------------------------------------------
  localparam int unsigned TC_MAX_FIELDS = 16;
  localparam int unsigned TC_TIME_W = 64;
  localparam int unsigned TC_SEG_W = 69;  // the widest segment: the sync token's head
  localparam int unsigned TC_SEG_LEN_W = 7;
  localparam int unsigned TC_LEN_W = 9;  // bundle lengths and the packer's occupancy
  localparam int unsigned TC_MARK_LEN = 4;
  localparam int unsigned TC_RUN_SHORT_LEN = 7;
  localparam int unsigned TC_RUN_LONG_LEN = 16;
  localparam int unsigned TC_RUN_SHORT_MAX = 8;
  localparam int unsigned TC_RUN_MAX = 4096;
  localparam int unsigned TC_RUN_CNT_W = 12;  // run length minus one
  localparam int unsigned TC_SYNC_HEAD_LEN = 69;
  localparam int unsigned TC_SYNC_SLOTS = 32;
  localparam int unsigned TC_POST_W = 24;
  localparam int unsigned TC_POST_MAX = (1 << TC_POST_W) - 1;
  localparam int unsigned TC_CNT_W = 32;  // status counters

  // Prefixes, low bit first in the stream.
  localparam logic TC_PFX_RECORD = 1'b0;
  localparam logic [1:0] TC_PFX_RUN = 2'b01;
  localparam logic [2:0] TC_PFX_SYNC = 3'b011;
  localparam logic [3:0] TC_PFX_MARK = 4'b0111;

  // -------------------------------------------------------------------------------------------
  // Field table
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [6:0] width;
    logic       delta;
    logic [4:0] dwidth;
  } tc_field_t;

  typedef tc_field_t [TC_MAX_FIELDS-1:0] tc_field_tab_t;

  // Default record: survey_probe's capture record without its timestamp, same bit positions.
  typedef struct packed {
    logic        win;
    logic [1:0]  stage;
    logic        trig;
    logic [5:0]  fault;
    logic [2:0]  rsp_id;
    logic [31:0] rdata;
    logic [2:0]  id;
    logic [31:0] wdata;
    logic [15:0] addr;
    logic        rvalid;
    logic        gnt;
    logic        we;
    logic        req;
  } tc_rec_t;

  localparam int unsigned TC_DEF_RECORD_W = 100;
  localparam int unsigned TC_DEF_NUM_FIELDS = 8;

  // verilator lint_off UNUSEDSIGNAL
  // The arguments are narrowed to the entry's member widths.
  function automatic tc_field_t tc_field(int unsigned width, bit delta, int unsigned dwidth);
    tc_field_t field;
    field.width  = 7'(width);
    field.delta  = delta;
    field.dwidth = 5'(dwidth);
    return field;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic tc_field_tab_t tc_def_fields();
    tc_field_tab_t tab;
    tab = '0;
    tab[0] = tc_field(4, 1'b0, 0);  // req, we, gnt, rvalid
    tab[1] = tc_field(16, 1'b1, 6);  // addr
    tab[2] = tc_field(32, 1'b1, 8);  // wdata
    tab[3] = tc_field(3, 1'b0, 0);  // id
    tab[4] = tc_field(32, 1'b1, 8);  // rdata
    tab[5] = tc_field(3, 1'b0, 0);  // rsp_id
    tab[6] = tc_field(7, 1'b0, 0);  // fault vector, trigger mark
    tab[7] = tc_field(3, 1'b0, 0);  // stage, win
    return tab;
  endfunction

  localparam tc_field_tab_t TC_DEF_FIELDS = tc_def_fields();

  // -------------------------------------------------------------------------------------------
  // Bounds of a field table (doc: worst-case bound)
  // -------------------------------------------------------------------------------------------
  function automatic int unsigned tc_field_off(tc_field_tab_t tab, int unsigned f);
    int unsigned off;
    off = 0;
    for (int unsigned j = 0; j < TC_MAX_FIELDS; j++) begin
      if (j < f) begin
        off += int'(tab[j].width);
      end
    end
    return off;
  endfunction

  // Longest code of a changed field in a record token.
  function automatic int unsigned tc_field_max(tc_field_tab_t tab, int unsigned f);
    return tab[f].delta ? int'(tab[f].width) + 1 : int'(tab[f].width);
  endfunction

  function automatic int unsigned tc_table_width(tc_field_tab_t tab, int unsigned nf);
    return tc_field_off(tab, nf);
  endfunction

  function automatic int unsigned tc_rec_max(tc_field_tab_t tab, int unsigned nf);
    int unsigned len;
    len = 1 + nf;
    for (int unsigned f = 0; f < TC_MAX_FIELDS; f++) begin
      if (f < nf) begin
        len += tc_field_max(tab, f);
      end
    end
    return len;
  endfunction

  function automatic int unsigned tc_charge_max(tc_field_tab_t tab, int unsigned nf);
    return TC_MARK_LEN + tc_rec_max(tab, nf);
  endfunction

  function automatic int unsigned tc_word_w(tc_field_tab_t tab, int unsigned nf);
    return (tc_charge_max(tab, nf) < 128) ? 128 : 256;
  endfunction

  function automatic int unsigned tc_sync_len(int unsigned record_w);
    return TC_SYNC_HEAD_LEN + record_w;
  endfunction

  function automatic int unsigned tc_bundle_max(tc_field_tab_t tab, int unsigned nf,
                                                int unsigned record_w);
    int unsigned rec_bundle;
    int unsigned sync_bundle;
    rec_bundle  = TC_RUN_LONG_LEN + TC_MARK_LEN + tc_rec_max(tab, nf);
    sync_bundle = TC_RUN_LONG_LEN + tc_sync_len(record_w);
    return (rec_bundle > sync_bundle) ? rec_bundle : sync_bundle;
  endfunction

  function automatic int unsigned tc_sync_excess(tc_field_tab_t tab, int unsigned nf,
                                                 int unsigned record_w);
    int unsigned word_w;
    word_w = tc_word_w(tab, nf);
    return (tc_sync_len(record_w) > word_w) ? tc_sync_len(record_w) - word_w : 0;
  endfunction

  function automatic int unsigned tc_stage_max(tc_field_tab_t tab, int unsigned nf,
                                               int unsigned record_w);
    return tc_word_w(tab, nf) + tc_sync_excess(tab, nf, record_w) + TC_RUN_LONG_LEN - 1;
  endfunction

  // Smallest SYNC_WORDS whose sync spacing pays each sync's excess back before the next one.
  function automatic int unsigned tc_sync_proof_min(tc_field_tab_t tab, int unsigned nf,
                                                    int unsigned record_w);
    int unsigned slack;
    int unsigned excess;
    int unsigned cycles;
    slack  = tc_word_w(tab, nf) - tc_charge_max(tab, nf);
    excess = tc_sync_excess(tab, nf, record_w);
    if (excess == 0 || slack == 0) begin
      return 1;
    end
    cycles = (excess + slack - 1) / slack;
    return ((cycles - 1) * tc_bundle_max(tab, nf, record_w)) / tc_word_w(tab, nf) + 1;
  endfunction

  function automatic int unsigned tc_sync_min(tc_field_tab_t tab, int unsigned nf,
                                              int unsigned record_w, int unsigned ring_words);
    int unsigned proof_min;
    int unsigned table_min;
    proof_min = tc_sync_proof_min(tab, nf, record_w);
    table_min = (ring_words / 16 > 2) ? ring_words / 16 : 2;
    return (proof_min > table_min) ? proof_min : table_min;
  endfunction

  function automatic int unsigned tc_sync_max(int unsigned ring_words);
    return ring_words / 2;
  endfunction

  function automatic int unsigned tc_pos_w(int unsigned ring_words, int unsigned word_w);
    return $clog2(ring_words * word_w) + 2;
  endfunction

  function automatic int unsigned tc_room_margin(tc_field_tab_t tab, int unsigned nf,
                                                 int unsigned record_w);
    return 2 * tc_bundle_max(tab, nf, record_w) + TC_RUN_LONG_LEN;
  endfunction

  // The fields in use are legal: widths 1..64, delta fields up to 32 bits with 1 <= D < W.
  function automatic bit tc_fields_legal(tc_field_tab_t tab, int unsigned nf);
    bit legal;
    legal = (nf >= 1) && (nf <= TC_MAX_FIELDS);
    for (int unsigned f = 0; f < TC_MAX_FIELDS; f++) begin
      if (f < nf) begin
        if (tab[f].width == '0 || int'(tab[f].width) > 64) begin
          legal = 1'b0;
        end
        if (tab[f].delta && (int'(tab[f].width) > 32 || tab[f].dwidth == '0 ||
                             int'(tab[f].dwidth) >= int'(tab[f].width))) begin
          legal = 1'b0;
        end
      end
    end
    return legal;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Configuration, states, status events
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0] sync_words;
    logic [31:0] post_count;
    logic        trig_in_en;
    logic [1:0]  fault_en;
  } tc_cfg_t;

  typedef enum logic [1:0] {
    TC_IDLE = 2'd0,
    TC_PRE  = 2'd1,
    TC_POST = 2'd2,
    TC_DONE = 2'd3
  } tc_state_e;

  typedef enum logic [1:0] {
    TC_STOP_NONE   = 2'd0,
    TC_STOP_POST   = 2'd1,
    TC_STOP_ROOM   = 2'd2,
    TC_STOP_DISARM = 2'd3
  } tc_stop_e;

  localparam int unsigned TC_NUM_EVENTS = 2;
  localparam int unsigned TC_EVT_ROOM_STOP = 0;
  localparam int unsigned TC_EVT_PACK_OVERFLOW = 1;

  // First-event record of the status bank.
  typedef struct packed {
    logic [TC_NUM_EVENTS-1:0] events;
    logic [TC_CNT_W-1:0]      words;
  } tc_event_rec_t;

endpackage
