// axi4_wr_track: write tracker of the AXI4 checker bank, stage E. A table of tracked writes
// with a one-hot age matrix, the data order queue with the burst in progress, and the queue
// of write beats that arrive ahead of their address. Checks WLAST, WSTRB lanes (also of early
// beats once their address arrives), the write response rules and write liveness; reports
// capacity events and runs lost mode when a write or an early beat cannot be held. After the
// block's own reset it stays empty and checks nothing until it is synchronised.

module axi4_wr_track
  import axi4_pkg::*;
#(
    parameter  int unsigned ID_W     = AX_ID_W,
    parameter  int unsigned ADDR_W   = AX_ADDR_W,
    parameter  int unsigned BUS_SIZE = 3,
    parameter  int unsigned MAX_WR   = AX_MAX_WR,
    parameter  int unsigned EARLY_W  = AX_EARLY_W,
    localparam int unsigned IdxW     = (MAX_WR > 1) ? $clog2(MAX_WR) : 1,
    localparam int unsigned CntW     = $clog2(MAX_WR + 1),
    localparam int unsigned ECntW    = $clog2(EARLY_W + 1)
) (
    input  logic                              clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                              aresetn_i,
    // The trackers are unsynchronised after the block's reset: take nothing, raise nothing.
    input  logic                              unsync_i,
    // AW handshake and its payload
    input  logic                              aw_hs_i,
    input  logic           [        ID_W-1:0] aw_id_i,
    input  logic           [      ADDR_W-1:0] aw_addr_i,
    input  logic           [    AX_LEN_W-1:0] aw_len_i,
    input  logic           [             2:0] aw_size_i,
    input  logic           [             1:0] aw_burst_i,
    input  logic                              aw_lock_i,
    input  logic                              aw_lanes_ok_i,
    // W handshake, its last bit and strobe summary
    input  logic                              w_hs_i,
    input  logic                              w_last_i,
    input  axi4_strb_sum_t                    w_sum_i,
    // B first VALID cycle, handshake, payload
    input  logic                              b_first_i,
    input  logic                              b_hs_i,
    input  logic           [        ID_W-1:0] b_id_i,
    input  logic           [             1:0] b_resp_i,
    input  logic           [    AX_EVT_W-1:0] wr_limit_i,
    output logic           [AX_WT_FAULTS-1:0] fault_o,
    output axi4_ctx_t                         ctx_w_o,
    output axi4_ctx_t                         ctx_wstrb_o,
    output axi4_ctx_t                         ctx_w_hs_o,
    output axi4_ctx_t                         ctx_b_o,
    output axi4_ctx_t                         ctx_b_hs_o,
    output axi4_ctx_t                         ctx_hang_o,
    output logic                              cap_wr_o,
    output logic                              cap_early_o,
    output logic                              lost_o,
    output logic           [        CntW-1:0] tracked_o,
    output logic           [       ECntW-1:0] early_o,
    output logic                              w_early_o,
    output logic           [    AX_LEN_W-1:0] w_beat_o
);

  if (ID_W < 1 || ID_W > AX_MAX_ID_W) begin : gen_bad_id_w
    $fatal(1, "axi4_wr_track: ID_W must be 1 to 8");
  end
  if (ADDR_W < 12 || ADDR_W > AX_MAX_ADDR_W) begin : gen_bad_addr_w
    $fatal(1, "axi4_wr_track: ADDR_W must be 12 to 32");
  end
  if (MAX_WR < 1 || MAX_WR > AX_MAX_TRACK) begin : gen_bad_max_wr
    $fatal(1, "axi4_wr_track: MAX_WR must be 1 to 32");
  end
  if (EARLY_W < 1 || EARLY_W > AX_MAX_EARLY) begin : gen_bad_early_w
    $fatal(1, "axi4_wr_track: EARLY_W must be 1 to 16");
  end

  localparam int unsigned StreamN = EARLY_W + 1;  // held early beats and this cycle's beat
  localparam int unsigned QuietW = 10;
  localparam logic [QuietW-1:0] OpenMax = '1;
  localparam logic signed [QuietW-1:0] LeadMax = {1'b0, {(QuietW - 1) {1'b1}}};
  localparam logic signed [QuietW-1:0] LeadMin = {1'b1, {(QuietW - 1) {1'b0}}};
  localparam logic [AX_EVT_W-1:0] WaitMax = '1;
  localparam logic [AX_LANE_W-1:0] BusMask = AX_LANE_W'((1 << BUS_SIZE) - 1);

  // -------------------------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------------------------
  // Write table: control bits reset, fields are data written at allocation.
  logic [MAX_WR-1:0] valid_q;
  logic [MAX_WR-1:0] done_q;  // last data beat accepted
  logic [MAX_WR-1:0] hflag_q;  // hang flagged
  logic [MAX_WR-1:0][MAX_WR-1:0] older_q;  // older_q[i][j]: entry j is older than entry i
  logic [MAX_WR-1:0][AX_EVT_W-1:0] wait_q;
  logic [MAX_WR-1:0][ID_W-1:0] id_q;
  logic [MAX_WR-1:0][ADDR_W-1:0] addr_q;
  logic [MAX_WR-1:0][AX_LEN_W-1:0] len_q;
  logic [MAX_WR-1:0][2:0] size_q;
  logic [MAX_WR-1:0][1:0] burst_q;
  logic [MAX_WR-1:0] lock_q;
  logic [MAX_WR-1:0] lanes_ok_q;
  logic [MAX_WR-1:0][AX_LANE_W-1:0] lo0_q;
  logic [MAX_WR-1:0][AX_LANE_W-1:0] wmask_q;

  // Data order queue of entries waiting for data; its head is the burst in progress.
  logic [MAX_WR-1:0][IdxW-1:0] oq_q;
  logic [IdxW-1:0] oq_rd_q;
  logic [IdxW-1:0] oq_wr_q;
  logic [CntW-1:0] oq_cnt_q;
  logic [AX_LEN_W-1:0] cur_beat_q;
  logic [AX_LANE_W-1:0] cur_lo_q;

  // Early beats, oldest first.
  logic [EARLY_W-1:0] e_last_q;
  axi4_strb_sum_t [EARLY_W-1:0] e_sum_q;
  logic [ECntW-1:0] ecnt_q;

  // Lost mode and the quiet counters over every write.
  logic lost_q;
  logic [QuietW-1:0] wr_open_q;
  logic signed [QuietW-1:0] w_lead_q;
  logic w_mid_q;
  logic quiet_sat_q;

  // -------------------------------------------------------------------------------------------
  // Index arithmetic
  // -------------------------------------------------------------------------------------------
  function automatic logic [IdxW-1:0] idx_inc(logic [IdxW-1:0] idx);
    return (32'(idx) == MAX_WR - 1) ? '0 : idx + IdxW'(1);
  endfunction

  logic              all_valid;
  logic              free_any;
  logic [  IdxW-1:0] free_idx;
  logic [MAX_WR-1:0] free_oh;

  // Lowest free entry, one-hot and as an index.
  // The lowest free entry comes from the common log-depth select, as the hang select does.
  logic [MAX_WR-1:0] free;

  assign free = ~valid_q;

  cmn_lowest_onehot #(
      .WIDTH(MAX_WR)
  ) u_free_sel (
      .req_i   (free),
      .onehot_o(free_oh),
      .any_o   (free_any)
  );

  always_comb begin
    free_idx = '0;
    for (int entry = 0; entry < MAX_WR; entry++) begin
      free_idx = free_idx | (free_oh[entry] ? IdxW'(entry) : '0);
    end
  end

  assign all_valid = &valid_q;

  // -------------------------------------------------------------------------------------------
  // Address side: a taken AW and its lanes
  // -------------------------------------------------------------------------------------------
  logic                 track;  // out of the watched reset and synchronised
  logic                 waiting;  // a tracked write is waiting for data at the start of N
  logic                 aw_take;
  logic [AX_LANE_W-1:0] new_lo0;
  logic [AX_LANE_W-1:0] new_wmask;

  assign track     = aresetn_i && !unsync_i;
  assign waiting   = oq_cnt_q != '0;
  assign aw_take   = aw_hs_i && !lost_q && !all_valid;
  assign new_lo0   = AX_LANE_W'(aw_addr_i[BUS_SIZE-1:0]);
  assign new_wmask = axi4_wrap_mask(aw_burst_i, aw_size_i, aw_len_i, BUS_SIZE);

  // -------------------------------------------------------------------------------------------
  // W beat of a known write: the head of the order queue
  // -------------------------------------------------------------------------------------------
  logic [     IdxW-1:0] head;
  logic [     IdxW-1:0] head_next;
  logic                 w_known;
  logic                 head_last;
  logic                 head_done;
  logic [AX_LANE_W-1:0] cur_lo_next;

  assign head = oq_q[oq_rd_q];
  assign head_next = oq_q[idx_inc(oq_rd_q)];
  assign w_known = w_hs_i && waiting;
  assign head_last = cur_beat_q == len_q[head];
  assign head_done = w_known && head_last;
  assign cur_lo_next = axi4_next_lo(cur_lo_q, burst_q[head], size_q[head], wmask_q[head], BUS_SIZE);

  logic known_wlast_bad;
  logic known_wstrb_bad;

  assign known_wlast_bad = w_known && (w_last_i != head_last);
  assign known_wstrb_bad = w_known && lanes_ok_q[head] && axi4_strb_bad(
      w_sum_i, cur_lo_q, size_q[head]
  );

  // -------------------------------------------------------------------------------------------
  // Early stream: held beats, then this cycle's beat when no write was waiting for it. A
  // taken AW with no write waiting takes the first min(BL, count) beats and checks them all.
  // -------------------------------------------------------------------------------------------
  logic                                         w_early;
  logic           [     ECntW:0]                s_cnt;
  logic           [ StreamN-1:0]                s_last;
  axi4_strb_sum_t [ StreamN-1:0]                s_sum;
  logic                                         early_take;  // the AW consumes early beats
  logic           [  AX_LEN_W:0]                aw_beats;
  logic           [     ECntW:0]                s_take;
  logic           [ StreamN-1:0][AX_LANE_W-1:0] s_lo;
  logic           [   StreamN:0][AX_LANE_W-1:0] s_lo_next;
  logic                                         early_wlast_bad;
  logic                                         early_wstrb_bad;
  logic           [AX_LEN_W-1:0]                early_wlast_beat;
  logic           [AX_LEN_W-1:0]                early_wstrb_beat;

  assign w_early    = w_hs_i && !waiting;
  assign s_cnt      = (ECntW + 1)'(ecnt_q) + (ECntW + 1)'(w_early);
  assign early_take = aw_take && !waiting;
  assign aw_beats   = {1'b0, aw_len_i} + (AX_LEN_W + 1)'(1);
  assign s_take     = ((AX_LEN_W + 1)'(s_cnt) < aw_beats) ? s_cnt : (ECntW + 1)'(aw_beats);

  always_comb begin
    for (int beat = 0; beat < StreamN; beat++) begin
      if (beat < EARLY_W && (ECntW + 1)'(beat) < (ECntW + 1)'(ecnt_q)) begin
        s_last[beat] = e_last_q[beat];
        s_sum[beat]  = e_sum_q[beat];
      end else begin
        s_last[beat] = w_last_i;
        s_sum[beat]  = w_sum_i;
      end
    end
  end

  // Lanes of every position of the stream (and of the beat after it), from the AW payload.
  always_comb begin
    for (int beat = 0; beat <= StreamN; beat++) begin
      s_lo_next[beat] = axi4_beat_lo(new_lo0, aw_burst_i, aw_size_i, new_wmask, beat, BUS_SIZE);
    end
    for (int beat = 0; beat < StreamN; beat++) begin
      s_lo[beat] = s_lo_next[beat];
    end
  end

  logic [StreamN-1:0] s_wlast_bad;
  logic [StreamN-1:0] s_wstrb_bad;

  // Every position of the stream is checked in parallel; the take count only selects. The
  // record names the lowest failing beat of its own code.
  always_comb begin
    early_wlast_bad  = 1'b0;
    early_wstrb_bad  = 1'b0;
    early_wlast_beat = '0;
    early_wstrb_beat = '0;
    for (int beat = StreamN - 1; beat >= 0; beat--) begin
      s_wlast_bad[beat] = early_take && ((ECntW + 1)'(beat) < s_take) &&
          (s_last[beat] != (AX_LEN_W'(beat) == aw_len_i));
      s_wstrb_bad[beat] = early_take && ((ECntW + 1)'(beat) < s_take) && aw_lanes_ok_i &&
          axi4_strb_bad(s_sum[beat], s_lo[beat], aw_size_i);
      early_wlast_bad = early_wlast_bad || s_wlast_bad[beat];
      early_wstrb_bad = early_wstrb_bad || s_wstrb_bad[beat];
      if (s_wlast_bad[beat]) begin
        early_wlast_beat = AX_LEN_W'(beat);
      end
      if (s_wstrb_bad[beat]) begin
        early_wstrb_beat = AX_LEN_W'(beat);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // B: the oldest tracked write of BID (data is accepted in age order, so it is also the
  // first of that ID to finish its data). The beat is matched in its first VALID cycle and
  // keeps that match while it waits, whatever its payload does, so a changed BID (an
  // UNSTABLE fault) neither retires another write nor moves the record.
  // -------------------------------------------------------------------------------------------
  logic [MAX_WR-1:0] b_match;
  logic [MAX_WR-1:0] b_sel;
  logic              b_any;
  logic              b_done;
  logic              b_lock;
  logic [ADDR_W-1:0] b_addr;
  logic              b_retire;
  logic [MAX_WR-1:0] b_held_q;  // the waiting beat's first-VALID match (one-hot or none)
  logic [MAX_WR-1:0] b_cur;  // the beat's match in this cycle
  logic [ADDR_W-1:0] b_cur_addr;

  always_comb begin
    for (int entry = 0; entry < MAX_WR; entry++) begin
      b_match[entry] = valid_q[entry] && (id_q[entry] == b_id_i);
    end
    for (int entry = 0; entry < MAX_WR; entry++) begin
      b_sel[entry] = b_match[entry] && ((b_match & older_q[entry]) == '0);
    end
    b_any  = |b_match;
    b_done = |(b_sel & done_q);
    b_lock = |(b_sel & lock_q);
    b_addr = '0;
    for (int entry = 0; entry < MAX_WR; entry++) begin
      b_addr = b_addr | (b_sel[entry] ? addr_q[entry] : '0);
    end
    if (!track) begin
      b_cur = '0;
    end else if (b_first_i) begin
      b_cur = b_done ? b_sel : '0;
    end else begin
      b_cur = b_held_q;
    end
    b_cur_addr = '0;
    for (int entry = 0; entry < MAX_WR; entry++) begin
      b_cur_addr = b_cur_addr | (b_cur[entry] ? addr_q[entry] : '0);
    end
  end

  assign b_retire = b_hs_i && (b_cur != '0);

  // -------------------------------------------------------------------------------------------
  // Liveness: each tracked write's wait against the limit, flagged once
  // -------------------------------------------------------------------------------------------
  logic [MAX_WR-1:0] hang;
  logic [MAX_WR-1:0] hang_oh;  // lowest flagged entry, for the record
  logic              hang_any;
  logic [  ID_W-1:0] hang_id;
  logic [ADDR_W-1:0] hang_addr;

  always_comb begin
    for (int entry = 0; entry < MAX_WR; entry++) begin
      hang[entry] = valid_q[entry] && !hflag_q[entry] && (wait_q[entry] > wr_limit_i);
    end
  end

  // The log-depth select keeps the lowest-entry choice shallow at 32 entries.
  cmn_lowest_onehot #(
      .WIDTH(MAX_WR)
  ) u_hang_sel (
      .req_i   (hang),
      .onehot_o(hang_oh),
      .any_o   (hang_any)
  );

  always_comb begin
    hang_id   = '0;
    hang_addr = '0;
    for (int entry = 0; entry < MAX_WR; entry++) begin
      hang_id   = hang_id | (hang_oh[entry] ? id_q[entry] : '0);
      hang_addr = hang_addr | (hang_oh[entry] ? addr_q[entry] : '0);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Capacity and lost mode
  // -------------------------------------------------------------------------------------------
  logic cap_wr;
  logic cap_early;
  logic quiet;
  logic lost_exit;
  logic hold_beat;

  assign cap_wr    = aw_hs_i && all_valid;
  assign hold_beat = w_early && !early_take && !lost_q;
  assign cap_early = hold_beat && (32'(ecnt_q) == EARLY_W);
  assign quiet     = (wr_open_q == '0) && (w_lead_q == '0) && !w_mid_q && !quiet_sat_q;
  assign lost_exit = lost_q && quiet && !aw_hs_i && !w_hs_i && !b_hs_i;

  // -------------------------------------------------------------------------------------------
  // Outputs: faults and contexts (all gated by the watched reset and the synchronisation)
  // -------------------------------------------------------------------------------------------
  always_comb begin
    fault_o = '0;
    if (track) begin
      fault_o[AX_WT_WLAST]         = known_wlast_bad || early_wlast_bad;
      fault_o[AX_WT_WSTRB]         = known_wstrb_bad || early_wstrb_bad;
      fault_o[AX_WT_B_NO_ADDR]     = b_first_i && !b_any && !lost_q;
      fault_o[AX_WT_B_BEFORE_LAST] = b_first_i && b_any && !b_done;
      fault_o[AX_WT_B_EXOKAY]      = b_first_i && b_done && !b_lock && (b_resp_i == AX_RESP_EXOKAY);
      fault_o[AX_WT_HANG]          = hang_any;
    end
  end

  always_comb begin
    ctx_w_o     = '0;
    ctx_wstrb_o = '0;
    if (w_known) begin
      ctx_w_o.id[ID_W-1:0] = id_q[head];
      ctx_w_o.addr[ADDR_W-1:0] = addr_q[head];
      ctx_w_o.beat = cur_beat_q;
      ctx_wstrb_o = ctx_w_o;
    end else if (early_take) begin
      ctx_w_o.id[ID_W-1:0] = aw_id_i;
      ctx_w_o.addr[ADDR_W-1:0] = aw_addr_i;
      ctx_wstrb_o = ctx_w_o;
      ctx_w_o.beat = early_wlast_beat;
      ctx_wstrb_o.beat = early_wstrb_beat;
    end
    // The handshake codes of W name the write in progress, with or without a beat.
    ctx_w_hs_o = '0;
    if (aresetn_i && waiting) begin
      ctx_w_hs_o.id[ID_W-1:0] = id_q[head];
      ctx_w_hs_o.addr[ADDR_W-1:0] = addr_q[head];
      ctx_w_hs_o.beat = cur_beat_q;
    end
    ctx_b_o                     = '0;
    ctx_b_o.id[ID_W-1:0]        = b_id_i;
    ctx_b_o.addr[ADDR_W-1:0]    = b_addr;
    ctx_b_hs_o                  = '0;
    ctx_b_hs_o.id[ID_W-1:0]     = b_id_i;
    ctx_b_hs_o.addr[ADDR_W-1:0] = b_cur_addr;
    ctx_hang_o                  = '0;
    ctx_hang_o.id[ID_W-1:0]     = hang_id;
    ctx_hang_o.addr[ADDR_W-1:0] = hang_addr;
  end

  assign cap_wr_o    = track && cap_wr;
  assign cap_early_o = track && cap_early;
  assign lost_o      = lost_q;
  assign w_early_o   = w_early;
  assign w_beat_o    = w_known ? cur_beat_q : '0;
  assign early_o     = ecnt_q;

  always_comb begin
    tracked_o = '0;
    for (int entry = 0; entry < MAX_WR; entry++) begin
      tracked_o = tracked_o + CntW'(valid_q[entry]);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------------------------
  logic [MAX_WR-1:0] alloc_oh;
  logic              new_done;  // the new write's data is all early
  logic              push;
  logic              pop;

  assign alloc_oh = aw_take ? free_oh : '0;
  assign new_done = early_take && ((AX_LEN_W + 1)'(s_take) == aw_beats);
  assign push     = aw_take && !new_done;
  assign pop      = head_done;

  // Early queue after this cycle: the stream less what the AW took, or plus a held beat.
  logic           [EARLY_W-1:0] e_last_d;
  axi4_strb_sum_t [EARLY_W-1:0] e_sum_d;
  logic           [  ECntW-1:0] ecnt_d;

  always_comb begin
    e_last_d = e_last_q;
    e_sum_d  = e_sum_q;
    ecnt_d   = ecnt_q;
    if (early_take) begin
      for (int slot = 0; slot < EARLY_W; slot++) begin
        e_last_d[slot] = s_last[EARLY_W-1];
        e_sum_d[slot]  = s_sum[EARLY_W-1];
        for (int shift = 0; shift < StreamN; shift++) begin
          if ((ECntW + 1)'(shift) == s_take && slot + shift < StreamN) begin
            e_last_d[slot] = s_last[slot+shift];
            e_sum_d[slot]  = s_sum[slot+shift];
          end
        end
      end
      ecnt_d = ECntW'(s_cnt - s_take);
    end else if (hold_beat && !cap_early) begin
      for (int slot = 0; slot < EARLY_W; slot++) begin
        if (ECntW'(slot) == ecnt_q) begin
          e_last_d[slot] = w_last_i;
          e_sum_d[slot]  = w_sum_i;
        end
      end
      ecnt_d = ecnt_q + ECntW'(1);
    end
    if (cap_wr || cap_early || lost_q) begin
      ecnt_d = '0;
    end
  end

  // Burst in progress after this cycle.
  logic [ AX_LEN_W-1:0] cur_beat_d;
  logic [AX_LANE_W-1:0] cur_lo_d;

  always_comb begin
    cur_beat_d = cur_beat_q;
    cur_lo_d   = cur_lo_q;
    if (w_known) begin
      cur_beat_d = cur_beat_q + AX_LEN_W'(1);
      cur_lo_d   = cur_lo_next;
    end
    if (pop) begin
      // The next queued write (a pop has at least one), or the write taken in this cycle when
      // the queue empties.
      cur_beat_d = '0;
      cur_lo_d   = (oq_cnt_q != CntW'(1)) ? lo0_q[head_next] : new_lo0;
    end
    if (early_take && !new_done) begin
      cur_beat_d = AX_LEN_W'(s_take);
      cur_lo_d   = s_lo_next[s_take];
    end
  end

  // Quiet counters over every write, tracked or not.
  logic        [QuietW-1:0] wr_open_d;
  logic signed [QuietW-1:0] w_lead_d;
  logic                     w_mid_d;
  logic                     quiet_sat_d;
  logic                     wlast_hs;

  assign wlast_hs = w_hs_i && w_last_i;

  always_comb begin
    wr_open_d   = wr_open_q;
    w_lead_d    = w_lead_q;
    w_mid_d     = w_mid_q;
    quiet_sat_d = quiet_sat_q;
    if (aw_hs_i && !b_hs_i) begin
      if (wr_open_q == OpenMax) begin
        quiet_sat_d = 1'b1;
      end else begin
        wr_open_d = wr_open_q + QuietW'(1);
      end
    end else if (b_hs_i && !aw_hs_i && wr_open_q != '0) begin
      wr_open_d = wr_open_q - QuietW'(1);
    end
    if (wlast_hs && !aw_hs_i) begin
      if (w_lead_q == LeadMax) begin
        quiet_sat_d = 1'b1;
      end else begin
        w_lead_d = w_lead_q + QuietW'(1);
      end
    end else if (aw_hs_i && !wlast_hs) begin
      if (w_lead_q == LeadMin) begin
        quiet_sat_d = 1'b1;
      end else begin
        w_lead_d = w_lead_q - QuietW'(1);
      end
    end
    if (w_hs_i) begin
      w_mid_d = !w_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      done_q      <= '0;
      hflag_q     <= '0;
      older_q     <= '0;
      wait_q      <= '0;
      oq_rd_q     <= '0;
      oq_wr_q     <= '0;
      oq_cnt_q    <= '0;
      cur_beat_q  <= '0;
      cur_lo_q    <= '0;
      ecnt_q      <= '0;
      lost_q      <= 1'b0;
      wr_open_q   <= '0;
      w_lead_q    <= '0;
      w_mid_q     <= 1'b0;
      quiet_sat_q <= 1'b0;
      b_held_q    <= '0;
    end else if (!track || lost_exit) begin
      // The watched reset empties the tracker, and it stays empty while unsynchronised;
      // leaving lost mode starts it afresh.
      valid_q    <= '0;
      done_q     <= '0;
      hflag_q    <= '0;
      older_q    <= '0;
      wait_q     <= '0;
      oq_rd_q    <= '0;
      oq_wr_q    <= '0;
      oq_cnt_q   <= '0;
      cur_beat_q <= '0;
      cur_lo_q   <= '0;
      ecnt_q     <= '0;
      lost_q     <= 1'b0;
      b_held_q   <= '0;
      if (!track) begin
        wr_open_q   <= '0;
        w_lead_q    <= '0;
        w_mid_q     <= 1'b0;
        quiet_sat_q <= 1'b0;
      end
    end else begin
      for (int entry = 0; entry < MAX_WR; entry++) begin
        if (alloc_oh[entry]) begin
          valid_q[entry] <= 1'b1;
          done_q[entry]  <= new_done;
          hflag_q[entry] <= 1'b0;
          wait_q[entry]  <= AX_EVT_W'(1);
          // Every valid entry is older than the new one; it is older than none.
          older_q[entry] <= valid_q;
        end else begin
          if (b_retire && b_cur[entry]) begin
            valid_q[entry] <= 1'b0;
          end
          if (pop && head == IdxW'(entry)) begin
            done_q[entry] <= 1'b1;
          end
          if (hang[entry]) begin
            hflag_q[entry] <= 1'b1;
          end
          if (valid_q[entry] && wait_q[entry] != WaitMax) begin
            wait_q[entry] <= wait_q[entry] + AX_EVT_W'(1);
          end
          older_q[entry] <= older_q[entry] & ~alloc_oh;
        end
      end
      if (push) begin
        oq_wr_q <= idx_inc(oq_wr_q);
      end
      if (pop) begin
        oq_rd_q <= idx_inc(oq_rd_q);
      end
      oq_cnt_q    <= oq_cnt_q + CntW'(push) - CntW'(pop);
      cur_beat_q  <= cur_beat_d;
      cur_lo_q    <= cur_lo_d;
      ecnt_q      <= ecnt_d;
      lost_q      <= lost_q || cap_wr || cap_early;
      wr_open_q   <= wr_open_d;
      w_lead_q    <= w_lead_d;
      w_mid_q     <= w_mid_d;
      quiet_sat_q <= quiet_sat_d;
      b_held_q    <= b_hs_i ? '0 : b_cur;
    end
  end

  // Table fields and queue slots are data: written at allocation, read only while valid.
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < MAX_WR; entry++) begin
      if (alloc_oh[entry]) begin
        id_q[entry]       <= aw_id_i;
        addr_q[entry]     <= aw_addr_i;
        len_q[entry]      <= aw_len_i;
        size_q[entry]     <= aw_size_i;
        burst_q[entry]    <= aw_burst_i;
        lock_q[entry]     <= aw_lock_i;
        lanes_ok_q[entry] <= aw_lanes_ok_i;
        lo0_q[entry]      <= new_lo0 & BusMask;
        wmask_q[entry]    <= new_wmask;
      end
    end
    if (push) begin
      oq_q[oq_wr_q] <= free_idx;
    end
    e_last_q <= e_last_d;
    e_sum_q  <= e_sum_d;
  end

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // Early beats exist only while no tracked write waits for data; the queue never holds more
  // writes than the table; the head is a valid entry that has not finished its data.
  a_early_only_without_wait :
  assert property (ecnt_q != '0 |-> oq_cnt_q == '0);
  a_queue_bound :
  assert property (32'(oq_cnt_q) <= MAX_WR && 32'(ecnt_q) <= EARLY_W);
  a_head_valid :
  assert property (oq_cnt_q != '0 |-> valid_q[head] && !done_q[head]);
  a_head_beat_in_burst :
  assert property (oq_cnt_q != '0 |-> cur_beat_q <= len_q[head]);
  // A taken AW always finds a free entry; a retirement hits a valid, finished write.
  a_alloc_free :
  assert property (aw_take |-> free_any);
  a_retire_done :
  assert property (b_retire |-> ((b_cur & valid_q & done_q) == b_cur) && $onehot(b_cur));
  a_sel_onehot :
  assert property ($onehot0(b_sel));
  // A B beat's match is the one of its first VALID cycle: a held match is a valid, finished
  // write, and a later cycle of the beat uses it, not the payload's BID.
  a_held_match_valid :
  assert property ($onehot0(b_held_q) && ((b_held_q & ~(valid_q & done_q)) == '0));
  a_first_match :
  assert property (track && b_first_i |-> b_cur == (b_done ? b_sel : '0));
  a_held_match_used :
  assert property (track && !b_first_i |-> b_cur == b_held_q);
  // While unsynchronised the tracker holds nothing and places nothing.
  a_unsync_empty :
  assert property (unsync_i |-> valid_q == '0 && oq_cnt_q == '0 && ecnt_q == '0 && !lost_q &&
                   b_held_q == '0 && b_cur == '0 && fault_o == '0);
  // The age matrix is antisymmetric over valid entries.
  for (genvar row = 0; row < MAX_WR; row++) begin : gen_age_asserts
    for (genvar col = 0; col < MAX_WR; col++) begin : gen_age_col
      if (row != col) begin : gen_pair
        a_age_antisym :
        assert property (valid_q[row] && valid_q[col] |-> older_q[row][col] != older_q[col][row]);
      end
    end
  end
  // In lost mode nothing is held early and no write is taken.
  a_lost_no_early :
  assert property (lost_q |-> !aw_take);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
