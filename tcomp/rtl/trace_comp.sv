// trace_comp: lossless trace compressor. One record per clock is coded against the previous
// one into tokens, packed bit-exactly into words and kept in an SRAM ring, with no stall and
// no loss whatever the stream; software reads the ring over the register slave when stopped.

module trace_comp
  import cmn_pkg::*;
  import tcomp_pkg::*;
  import tcomp_reg_pkg::*;
#(
    parameter type           rec_t      = tcomp_pkg::tc_rec_t,
    parameter int unsigned   RECORD_W   = TC_DEF_RECORD_W,
    parameter int unsigned   NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter tc_field_tab_t FIELDS     = TC_DEF_FIELDS,
    parameter int unsigned   RING_WORDS = 1024,
    parameter bit            AUTO_ARM   = 1'b1,
    parameter type           slv_req_t  = cmn_pkg::cmn_slv_req_t,
    parameter type           slv_rsp_t  = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  rec_t     rec_i,
    input  logic     rec_valid_i,
    input  logic     trig_i,
    input  slv_req_t slv_req_i,
    output logic     slv_gnt_o,
    output slv_rsp_t slv_rsp_o,
    output logic     trig_o,
    output logic     fault_o,
    output logic     irq_o
);

  // -------------------------------------------------------------------------------------------
  // Derived figures and elaboration checks (doc: parameters, worst-case bound)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned ChargeMax = tc_charge_max(FIELDS, NUM_FIELDS);
  localparam int unsigned WordW = tc_word_w(FIELDS, NUM_FIELDS);
  localparam int unsigned PosW = tc_pos_w(RING_WORDS, WordW);
  localparam int unsigned SyncMin = tc_sync_min(FIELDS, NUM_FIELDS, RECORD_W, RING_WORDS);
  localparam int unsigned SyncMax = tc_sync_max(RING_WORDS);
  localparam int unsigned RoomMargin = tc_room_margin(FIELDS, NUM_FIELDS, RECORD_W);
  localparam int unsigned AddrW = $clog2(RING_WORDS);
  localparam int unsigned NumSeg = 3 + NUM_FIELDS;

  if ($bits(rec_t) != RECORD_W) begin : gen_bad_rec_t
    $fatal(1, "trace_comp: RECORD_W must equal $bits(rec_t)");
  end
  if (!tc_fields_legal(FIELDS, NUM_FIELDS)) begin : gen_bad_fields
    $fatal(
        1,
        "trace_comp: illegal field table (NUM_FIELDS 1 to 16, widths 1 to 64, ",
        "delta fields up to 32 bits with 1 <= D < width)"
    );
  end
  if (tc_table_width(FIELDS, NUM_FIELDS) != RECORD_W) begin : gen_bad_table_width
    $fatal(1, "trace_comp: the field widths must sum to RECORD_W");
  end
  if (ChargeMax >= 256) begin : gen_bad_bound
    $fatal(
        1,
        "trace_comp: the longest record token and the trigger marker do not fit a ",
        "256-bit word: the worst case would not fit one word per cycle"
    );
  end
  if (RING_WORDS < 16 || (RING_WORDS & (RING_WORDS - 1)) != 0) begin : gen_bad_ring
    $fatal(1, "trace_comp: RING_WORDS must be a power of two of at least 16");
  end
  if (SyncMin > SyncMax) begin : gen_bad_sync
    $fatal(1, "trace_comp: the ring is too small for the field table's sync spacing");
  end

  // -------------------------------------------------------------------------------------------
  // Stage I: input flops, no logic in front of them
  // -------------------------------------------------------------------------------------------
  logic                  in_valid_q;
  logic                  in_trig_q;
  logic [  RECORD_W-1:0] in_rec_q;
  logic [CMN_TIME_W-1:0] in_time_q;
  logic [CMN_TIME_W-1:0] time_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_trig_q  <= 1'b0;
    end else begin
      in_valid_q <= rec_valid_i;
      in_trig_q  <= trig_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_rec_q  <= RECORD_W'(rec_i);
    in_time_q <= time_now;
  end

  // -------------------------------------------------------------------------------------------
  // Time base
  // -------------------------------------------------------------------------------------------
  logic                  time_load;
  logic [CMN_TIME_W-1:0] time_load_value;

  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_load_value),
      .time_o      (time_now)
  );

  // -------------------------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------------------------
  logic                        cmd_commit;
  logic                        cmd_cancel;
  logic                        cmd_clear;
  logic                        cmd_arm;
  logic                        cmd_sw_trig;
  logic                        cmd_disarm;
  logic                        stg_we;
  tc_cfg_t                     stg_cfg;
  tc_cfg_t                     staged;
  tc_cfg_t                     active;
  cmn_commit_e                 commit_state;
  logic        [ REASON_W-1:0] commit_reason;
  logic                        reject_err;
  logic                        commit_pending;
  logic        [CMN_EVT_W-1:0] land_count;
  logic                        landed;
  logic                        rejected;

  tcomp_cfg #(
      .RING_WORDS(RING_WORDS),
      .SYNC_MIN  (SyncMin),
      .SYNC_MAX  (SyncMax)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we),
      .stg_cfg_i   (stg_cfg),
      .commit_i    (cmd_commit),
      .cancel_i    (cmd_cancel),
      .clear_i     (cmd_clear),
      .staged_o    (staged),
      .active_o    (active),
      .state_o     (commit_state),
      .reason_o    (commit_reason),
      .reject_err_o(reject_err),
      .pending_o   (commit_pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  // -------------------------------------------------------------------------------------------
  // Stages C and L
  // -------------------------------------------------------------------------------------------
  logic                                    l_valid;
  logic                                    l_same;
  logic                                    l_trig;
  logic [ TC_TIME_W-1:0]                   l_time;
  logic [  RECORD_W-1:0]                   l_full;
  logic [NUM_FIELDS-1:0]                   l_changed;
  logic [NUM_FIELDS-1:0][    TC_SEG_W-1:0] l_code;
  logic [NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] l_len;
  logic [  TC_LEN_W-1:0]                   l_rec_len;

  tcomp_compare #(
      .RECORD_W  (RECORD_W),
      .NUM_FIELDS(NUM_FIELDS),
      .FIELDS    (FIELDS)
  ) u_compare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (in_valid_q),
      .rec_i      (in_rec_q),
      .trig_i     (in_trig_q),
      .time_i     (in_time_q),
      .l_valid_o  (l_valid),
      .l_same_o   (l_same),
      .l_trig_o   (l_trig),
      .l_time_o   (l_time),
      .l_full_o   (l_full),
      .l_changed_o(l_changed),
      .l_code_o   (l_code),
      .l_len_o    (l_len),
      .l_rec_len_o(l_rec_len)
  );

  // -------------------------------------------------------------------------------------------
  // Stage E: capture states and the encoder
  // -------------------------------------------------------------------------------------------
  logic                      cap;
  logic                      stop;
  logic                      clear;
  logic                      cycle_trig;
  logic                      place;
  tc_state_e                 cap_state;
  logic                      draining;
  logic                      placed;
  tc_stop_e                  stop_cause;
  logic      [TC_POST_W-1:0] post_left;
  logic      [ TC_CNT_W-1:0] records;
  logic      [ TC_CNT_W-1:0] cycles;
  logic                      cap_done;
  logic                      room_stop;
  logic                      sync_now;
  logic      [     PosW-1:0] pos;
  logic                      pack_done;

  tcomp_capture #(
      .RING_WORDS (RING_WORDS),
      .WORD_W     (WordW),
      .PW         (PosW),
      .ROOM_MARGIN(RoomMargin),
      .AUTO_ARM   (AUTO_ARM)
  ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .arm_i       (cmd_arm),
      .disarm_i    (cmd_disarm),
      .sw_trig_i   (cmd_sw_trig),
      .l_valid_i   (l_valid),
      .l_trig_i    (l_trig),
      .trig_in_en_i(active.trig_in_en),
      .post_count_i(active.post_count),
      .pos_i       (pos),
      .sync_i      (sync_now),
      .drain_done_i(pack_done),
      .cap_o       (cap),
      .stop_o      (stop),
      .clear_o     (clear),
      .trig_o      (cycle_trig),
      .place_o     (place),
      .state_o     (cap_state),
      .draining_o  (draining),
      .placed_o    (placed),
      .stop_cause_o(stop_cause),
      .post_left_o (post_left),
      .records_o   (records),
      .cycles_o    (cycles),
      .done_o      (cap_done),
      .room_stop_o (room_stop)
  );

  logic                                  bnd_valid;
  logic                                  bnd_end;
  logic [  NumSeg-1:0][    TC_SEG_W-1:0] bnd_val;
  logic [  NumSeg-1:0][TC_SEG_LEN_W-1:0] bnd_len;
  logic [TC_LEN_W-1:0]                   bnd_total;
  logic                                  bnd_sync;
  // verilator lint_off UNUSEDSIGNAL
  // The bundle's trigger bit is for unit benches; the ring takes the placing cycle's token.
  logic                                  bnd_trig;
  // verilator lint_on UNUSEDSIGNAL
  logic [    PosW-1:0]                   bnd_tok_pos;

  tcomp_encode #(
      .RECORD_W  (RECORD_W),
      .NUM_FIELDS(NUM_FIELDS),
      .FIELDS    (FIELDS),
      .WORD_W    (WordW),
      .PW        (PosW)
  ) u_encode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .cap_i        (cap),
      .stop_i       (stop),
      .trig_i       (cycle_trig),
      .sync_words_i (active.sync_words),
      .l_valid_i    (l_valid),
      .l_same_i     (l_same),
      .l_time_i     (l_time),
      .l_full_i     (l_full),
      .l_changed_i  (l_changed),
      .l_code_i     (l_code),
      .l_len_i      (l_len),
      .l_rec_len_i  (l_rec_len),
      .sync_o       (sync_now),
      .pos_o        (pos),
      .bnd_valid_o  (bnd_valid),
      .bnd_end_o    (bnd_end),
      .bnd_val_o    (bnd_val),
      .bnd_len_o    (bnd_len),
      .bnd_total_o  (bnd_total),
      .bnd_sync_o   (bnd_sync),
      .bnd_trig_o   (bnd_trig),
      .bnd_tok_pos_o(bnd_tok_pos)
  );

  // The placing cycle's token position goes to the ring with its bundle, one cycle later.
  logic place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= 1'b0;
    end else begin
      place_q <= place && !clear;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Stages O, S, P and the ring
  // -------------------------------------------------------------------------------------------
  logic             pack_wr;
  logic [WordW-1:0] pack_word;
  logic [      8:0] pack_bits;
  // verilator lint_off UNUSEDSIGNAL
  // The occupancy is for the packer's bench and the formal check.
  logic [      8:0] pack_occ;
  // verilator lint_on UNUSEDSIGNAL
  logic             pack_ovf;

  tcomp_pack #(
      .RECORD_W  (RECORD_W),
      .NUM_FIELDS(NUM_FIELDS),
      .FIELDS    (FIELDS),
      .WORD_W    (WordW)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .bnd_valid_i(bnd_valid),
      .bnd_end_i  (bnd_end),
      .bnd_val_i  (bnd_val),
      .bnd_len_i  (bnd_len),
      .bnd_total_i(bnd_total),
      .wr_o       (pack_wr),
      .word_o     (pack_word),
      .word_bits_o(pack_bits),
      .done_o     (pack_done),
      .occ_o      (pack_occ),
      .ovf_o      (pack_ovf)
  );

  logic                ring_rd_req;
  logic [   AddrW-1:0] ring_rd_index;
  logic [   WordW-1:0] ring_rdata;
  logic [     AddrW:0] ring_valid;
  logic [   AddrW-1:0] ring_wptr;
  logic [TC_CNT_W-1:0] ring_words;
  logic                ring_wrapped;
  logic [         8:0] ring_tail;
  logic                sync_valid;
  logic [        15:0] sync_index;
  logic [         7:0] sync_bit;
  logic [        15:0] trig_index;
  logic [         7:0] trig_bit;

  tcomp_ring #(
      .WORD_W    (WordW),
      .RING_WORDS(RING_WORDS),
      .PW        (PosW)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .wr_i        (pack_wr),
      .word_i      (pack_word),
      .word_bits_i (pack_bits),
      .sync_push_i (bnd_valid && bnd_sync),
      .trig_place_i(place_q),
      .tok_pos_i   (bnd_tok_pos),
      .rd_req_i    (ring_rd_req),
      .rd_index_i  (ring_rd_index),
      .rd_data_o   (ring_rdata),
      .valid_o     (ring_valid),
      .wptr_o      (ring_wptr),
      .words_o     (ring_words),
      .wrapped_o   (ring_wrapped),
      .tail_o      (ring_tail),
      .sync_valid_o(sync_valid),
      .sync_index_o(sync_index),
      .sync_bit_o  (sync_bit),
      .trig_index_o(trig_index),
      .trig_bit_o  (trig_bit)
  );

  // -------------------------------------------------------------------------------------------
  // Status events and the slave
  // -------------------------------------------------------------------------------------------
  logic          [TC_NUM_EVENTS-1:0]                sticky_clr;
  logic          [TC_NUM_EVENTS-1:0]                sticky;
  logic          [TC_NUM_EVENTS-1:0][CMN_EVT_W-1:0] event_count;
  logic                                             fv_valid;
  tc_event_rec_t                                    fv_rec;
  logic          [   CMN_TIME_W-1:0]                fv_time;
  logic                                             any_event;
  logic          [TC_NUM_EVENTS-1:0]                events;

  always_comb begin
    events = '0;
    events[TC_EVT_ROOM_STOP] = room_stop;
    events[TC_EVT_PACK_OVERFLOW] = pack_ovf;
  end

  tcomp_status u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (events),
      .en_i         (active.fault_en),
      .words_i      (ring_words),
      .time_i       (time_now),
      .clear_i      (cmd_clear),
      .sticky_clr_i (sticky_clr),
      .sw_trig_i    (cmd_sw_trig),
      .sticky_o     (sticky),
      .count_o      (event_count),
      .first_valid_o(fv_valid),
      .first_rec_o  (fv_rec),
      .first_time_o (fv_time),
      .any_o        (any_event),
      .fault_pin_o  (fault_o),
      .trig_o       (trig_o)
  );

  tcomp_slave #(
      .RECORD_W  (RECORD_W),
      .NUM_FIELDS(NUM_FIELDS),
      .FIELDS    (FIELDS),
      .WORD_W    (WordW),
      .RING_WORDS(RING_WORDS),
      .SYNC_MIN  (SyncMin),
      .SYNC_MAX  (SyncMax),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_slave (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slv_req_i        (slv_req_i),
      .slv_gnt_o        (slv_gnt_o),
      .slv_rsp_o        (slv_rsp_o),
      .time_i           (time_now),
      .time_load_o      (time_load),
      .time_load_value_o(time_load_value),
      .cmd_commit_o     (cmd_commit),
      .cmd_cancel_o     (cmd_cancel),
      .cmd_clear_o      (cmd_clear),
      .cmd_arm_o        (cmd_arm),
      .cmd_sw_trig_o    (cmd_sw_trig),
      .cmd_disarm_o     (cmd_disarm),
      .sticky_clr_o     (sticky_clr),
      .stg_we_o         (stg_we),
      .stg_cfg_o        (stg_cfg),
      .staged_i         (staged),
      .active_i         (active),
      .commit_state_i   (commit_state),
      .commit_reason_i  (commit_reason),
      .reject_err_i     (reject_err),
      .commit_pending_i (commit_pending),
      .land_count_i     (land_count),
      .sticky_i         (sticky),
      .count_i          (event_count),
      .fv_valid_i       (fv_valid),
      .fv_i             (fv_rec),
      .fv_time_i        (fv_time),
      .fault_pin_i      (fault_o),
      .state_i          (cap_state),
      .draining_i       (draining),
      .placed_i         (placed),
      .stop_cause_i     (stop_cause),
      .post_left_i      (post_left),
      .records_i        (records),
      .cycles_i         (cycles),
      .ring_valid_i     (ring_valid),
      .ring_wptr_i      (ring_wptr),
      .ring_words_i     (ring_words),
      .ring_wrapped_i   (ring_wrapped),
      .ring_tail_i      (ring_tail),
      .sync_valid_i     (sync_valid),
      .sync_index_i     (sync_index),
      .sync_bit_i       (sync_bit),
      .trig_index_i     (trig_index),
      .trig_bit_i       (trig_bit),
      .ring_rd_req_o    (ring_rd_req),
      .ring_rd_index_o  (ring_rd_index),
      .ring_rdata_i     (ring_rdata),
      .evt_fault_i      (any_event),
      .evt_frozen_i     (cap_done),
      .evt_landed_i     (landed),
      .evt_rejected_i   (rejected),
      .evt_trigger_i    (place),
      .irq_o            (irq_o)
  );

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // No loss: the packer never overflows, and a word and a trace read never share the port.
  a_no_pack_overflow :
  assert property (!pack_ovf);
  a_ring_port_apart :
  assert property (!(pack_wr && ring_rd_req));
  // Words are written only while capturing or draining.
  a_write_when_armed :
  assert property (pack_wr |-> cap_state == TC_PRE || cap_state == TC_POST);
  a_outputs_known :
  assert property (!$isunknown({slv_gnt_o, trig_o, fault_o, irq_o}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
