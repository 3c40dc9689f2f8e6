// axi4_rd_track: read tracker of the AXI4 checker bank, stage E. A table of tracked reads with
// a one-hot age matrix: an R beat is matched to the oldest outstanding read of its RID, so
// same-ID reads return in order and different IDs interleave freely. Checks RID, RLAST and
// EXOKAY, read liveness, and counts per ID the reads it could not take (capacity). After the
// block's own reset it stays empty and checks nothing until it is synchronised.

module axi4_rd_track
  import axi4_pkg::*;
#(
    parameter  int unsigned ID_W   = AX_ID_W,
    parameter  int unsigned ADDR_W = AX_ADDR_W,
    parameter  int unsigned MAX_RD = AX_MAX_RD,
    localparam int unsigned IdxW   = (MAX_RD > 1) ? $clog2(MAX_RD) : 1,
    localparam int unsigned CntW   = $clog2(MAX_RD + 1)
) (
    input  logic                         clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         aresetn_i,
    // The trackers are unsynchronised after the block's reset: take nothing, raise nothing.
    input  logic                         unsync_i,
    input  logic                         ar_hs_i,
    input  logic      [        ID_W-1:0] ar_id_i,
    input  logic      [      ADDR_W-1:0] ar_addr_i,
    input  logic      [    AX_LEN_W-1:0] ar_len_i,
    input  logic                         ar_lock_i,
    input  logic                         r_first_i,
    input  logic                         r_hs_i,
    input  logic      [        ID_W-1:0] r_id_i,
    input  logic      [             1:0] r_resp_i,
    input  logic                         r_last_i,
    input  logic      [    AX_EVT_W-1:0] rd_limit_i,
    output logic      [AX_RT_FAULTS-1:0] fault_o,
    output axi4_ctx_t                    ctx_r_o,
    output axi4_ctx_t                    ctx_hang_o,
    output logic                         cap_rd_o,
    output logic                         untracked_o,
    output logic                         stuck_o,
    output logic      [        CntW-1:0] tracked_o,
    output logic      [    AX_LEN_W-1:0] r_beat_o
);

  if (ID_W < 1 || ID_W > AX_MAX_ID_W) begin : gen_bad_id_w
    $fatal(1, "axi4_rd_track: ID_W must be 1 to 8");
  end
  if (ADDR_W < 12 || ADDR_W > AX_MAX_ADDR_W) begin : gen_bad_addr_w
    $fatal(1, "axi4_rd_track: ADDR_W must be 12 to 32");
  end
  if (MAX_RD < 1 || MAX_RD > AX_MAX_TRACK) begin : gen_bad_max_rd
    $fatal(1, "axi4_rd_track: MAX_RD must be 1 to 32");
  end

  localparam int unsigned NumIds = 1 << ID_W;
  localparam int unsigned UntrackedW = 4;
  localparam logic [UntrackedW-1:0] UntrackedStuck = '1;  // saturated: unchecked until reset
  localparam logic [AX_EVT_W-1:0] WaitMax = '1;

  // Read table: control bits reset, fields are data written at allocation.
  logic [MAX_RD-1:0]                 valid_q;
  logic [MAX_RD-1:0]                 last_q;  // the next beat is the read's last
  logic [MAX_RD-1:0]                 hflag_q;
  logic [MAX_RD-1:0][    MAX_RD-1:0] older_q;  // older_q[i][j]: entry j is older than entry i
  logic [MAX_RD-1:0][  AX_EVT_W-1:0] wait_q;
  logic [MAX_RD-1:0][  AX_LEN_W-1:0] beat_q;
  logic [MAX_RD-1:0][      ID_W-1:0] id_q;
  logic [MAX_RD-1:0][    ADDR_W-1:0] addr_q;
  logic [MAX_RD-1:0][  AX_LEN_W-1:0] len_q;
  logic [MAX_RD-1:0]                 lock_q;
  logic [NumIds-1:0][UntrackedW-1:0] untracked_q;

  // Lowest free entry.
  logic                              free_any;
  logic [  IdxW-1:0]                 free_idx;
  logic [MAX_RD-1:0]                 free_oh;
  logic                              all_valid;

  // The lowest free entry comes from the common log-depth select, as the hang select does.
  logic [MAX_RD-1:0]                 free;

  assign free = ~valid_q;

  cmn_lowest_onehot #(
      .WIDTH(MAX_RD)
  ) u_free_sel (
      .req_i   (free),
      .onehot_o(free_oh),
      .any_o   (free_any)
  );

  always_comb begin
    free_idx = '0;
    for (int entry = 0; entry < MAX_RD; entry++) begin
      free_idx = free_idx | (free_oh[entry] ? IdxW'(entry) : '0);
    end
  end

  assign all_valid = &valid_q;

  // -------------------------------------------------------------------------------------------
  // R: match[i] = valid & id = RID; the oldest match has no older match (age matrix). The
  // beat is matched in its first VALID cycle and keeps that match while it waits, so a changed
  // RID (an UNSTABLE fault) neither counts against another read nor moves the record.
  // -------------------------------------------------------------------------------------------
  logic [    MAX_RD-1:0] r_held_q;  // the waiting beat's first-VALID match (one-hot or none)
  logic [    MAX_RD-1:0] r_cur;  // the beat's match in this cycle
  logic                  r_cur_any;
  logic                  r_cur_last;
  logic [    ADDR_W-1:0] r_cur_addr;
  logic [  AX_LEN_W-1:0] r_cur_beat;
  logic [    MAX_RD-1:0] r_match;
  logic [    MAX_RD-1:0] r_sel;
  logic                  r_any;
  logic                  r_is_last;
  logic                  r_lock;
  logic [UntrackedW-1:0] r_untracked;
  logic                  track;  // out of the watched reset and synchronised

  assign track = aresetn_i && !unsync_i;

  always_comb begin
    for (int entry = 0; entry < MAX_RD; entry++) begin
      r_match[entry] = valid_q[entry] && (id_q[entry] == r_id_i);
    end
    for (int entry = 0; entry < MAX_RD; entry++) begin
      r_sel[entry] = r_match[entry] && ((r_match & older_q[entry]) == '0);
    end
    r_any     = |r_match;
    r_is_last = |(r_sel & last_q);
    r_lock    = |(r_sel & lock_q);
    if (!track) begin
      r_cur = '0;
    end else if (r_first_i) begin
      r_cur = r_sel;
    end else begin
      r_cur = r_held_q;
    end
    r_cur_any  = |r_cur;
    r_cur_last = |(r_cur & last_q);
    r_cur_addr = '0;
    r_cur_beat = '0;
    for (int entry = 0; entry < MAX_RD; entry++) begin
      r_cur_addr = r_cur_addr | (r_cur[entry] ? addr_q[entry] : '0);
      r_cur_beat = r_cur_beat | (r_cur[entry] ? beat_q[entry] : '0);
    end
  end

  assign r_untracked = untracked_q[r_id_i];

  // -------------------------------------------------------------------------------------------
  // AR: taken when there is room and its ID has no untracked read ahead of it
  // -------------------------------------------------------------------------------------------
  logic ar_take;
  logic cap_rd;

  assign ar_take = ar_hs_i && !all_valid && (untracked_q[ar_id_i] == '0);
  assign cap_rd  = ar_hs_i && !ar_take;

  // Liveness
  logic [MAX_RD-1:0] hang;
  logic [MAX_RD-1:0] hang_oh;  // lowest flagged entry, for the record
  logic              hang_any;
  logic [  ID_W-1:0] hang_id;
  logic [ADDR_W-1:0] hang_addr;

  always_comb begin
    for (int entry = 0; entry < MAX_RD; entry++) begin
      hang[entry] = valid_q[entry] && !hflag_q[entry] && (wait_q[entry] > rd_limit_i);
    end
  end

  // The log-depth select keeps the lowest-entry choice shallow at 32 entries.
  cmn_lowest_onehot #(
      .WIDTH(MAX_RD)
  ) u_hang_sel (
      .req_i   (hang),
      .onehot_o(hang_oh),
      .any_o   (hang_any)
  );

  always_comb begin
    hang_id   = '0;
    hang_addr = '0;
    for (int entry = 0; entry < MAX_RD; entry++) begin
      hang_id   = hang_id | (hang_oh[entry] ? id_q[entry] : '0);
      hang_addr = hang_addr | (hang_oh[entry] ? addr_q[entry] : '0);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------
  always_comb begin
    fault_o = '0;
    if (track) begin
      fault_o[AX_RT_NO_READ] = r_first_i && !r_any && (r_untracked == '0);
      fault_o[AX_RT_RLAST]   = r_first_i && r_any && (r_last_i != r_is_last);
      fault_o[AX_RT_EXOKAY]  = r_first_i && r_any && !r_lock && (r_resp_i == AX_RESP_EXOKAY);
      fault_o[AX_RT_HANG]    = hang_any;
    end
  end

  always_comb begin
    ctx_r_o                     = '0;
    ctx_r_o.id[ID_W-1:0]        = r_id_i;
    ctx_r_o.addr[ADDR_W-1:0]    = r_cur_addr;
    ctx_r_o.beat                = r_cur_beat;
    ctx_hang_o                  = '0;
    ctx_hang_o.id[ID_W-1:0]     = hang_id;
    ctx_hang_o.addr[ADDR_W-1:0] = hang_addr;
  end

  assign cap_rd_o = track && cap_rd;
  assign r_beat_o = (r_hs_i && r_cur_any) ? r_cur_beat : '0;

  always_comb begin
    tracked_o   = '0;
    untracked_o = 1'b0;
    stuck_o     = 1'b0;
    for (int entry = 0; entry < MAX_RD; entry++) begin
      tracked_o = tracked_o + CntW'(valid_q[entry]);
    end
    for (int id = 0; id < NumIds; id++) begin
      untracked_o = untracked_o || (untracked_q[id] != '0);
      stuck_o     = stuck_o || (untracked_q[id] == UntrackedStuck);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------------------------
  logic [MAX_RD-1:0] alloc_oh;
  logic              r_count;  // the beat counts against its tracked read
  logic              r_retire;
  logic              r_lost_last;  // the last beat of an untracked read

  assign alloc_oh = ar_take ? free_oh : '0;
  assign r_count = r_hs_i && r_cur_any;
  assign r_retire = r_count && r_cur_last;
  assign r_lost_last = r_hs_i && !r_cur_any && r_last_i && (r_untracked != '0) &&
      (r_untracked != UntrackedStuck);

  logic [NumIds-1:0][UntrackedW-1:0] untracked_d;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      logic inc;
      logic dec;
      inc = cap_rd && (ar_id_i == ID_W'(id)) && (untracked_q[id] != UntrackedStuck);
      dec = r_lost_last && (r_id_i == ID_W'(id));
      untracked_d[id] = untracked_q[id] + UntrackedW'(inc) - UntrackedW'(dec);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      last_q      <= '0;
      hflag_q     <= '0;
      older_q     <= '0;
      wait_q      <= '0;
      beat_q      <= '0;
      untracked_q <= '0;
      r_held_q    <= '0;
    end else if (!track) begin
      // The watched reset empties the tracker, and it stays empty while unsynchronised.
      valid_q     <= '0;
      last_q      <= '0;
      hflag_q     <= '0;
      older_q     <= '0;
      wait_q      <= '0;
      beat_q      <= '0;
      untracked_q <= '0;
      r_held_q    <= '0;
    end else begin
      for (int entry = 0; entry < MAX_RD; entry++) begin
        if (alloc_oh[entry]) begin
          valid_q[entry] <= 1'b1;
          last_q[entry]  <= ar_len_i == '0;
          hflag_q[entry] <= 1'b0;
          wait_q[entry]  <= AX_EVT_W'(1);
          beat_q[entry]  <= '0;
          older_q[entry] <= valid_q;
        end else begin
          if (r_count && r_cur[entry]) begin
            beat_q[entry] <= beat_q[entry] + AX_LEN_W'(1);
            last_q[entry] <= (beat_q[entry] + AX_LEN_W'(1)) == len_q[entry];
            if (r_cur_last) begin
              valid_q[entry] <= 1'b0;
            end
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
      untracked_q <= untracked_d;
      r_held_q    <= r_hs_i ? '0 : r_cur;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < MAX_RD; entry++) begin
      if (alloc_oh[entry]) begin
        id_q[entry]   <= ar_id_i;
        addr_q[entry] <= ar_addr_i;
        len_q[entry]  <= ar_len_i;
        lock_q[entry] <= ar_lock_i;
      end
    end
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
  default disable iff (!rst_ni || !rst_seen); a_alloc_free :
  assert property (ar_take |-> free_any);
  a_sel_onehot :
  assert property ($onehot0(r_sel));
  a_sel_matches :
  assert property (r_any |-> $onehot(r_sel));
  // A tracked read's beat index never passes its length, and the flag follows the index.
  for (genvar entry = 0; entry < MAX_RD; entry++) begin : gen_entry_asserts
    a_beat_in_burst :
    assert property (valid_q[entry] |-> beat_q[entry] <= len_q[entry]);
    a_last_flag :
    assert property (valid_q[entry] |-> last_q[entry] == (beat_q[entry] == len_q[entry]));
  end
  // An ID with untracked reads takes no new read, so its tracked reads stay the oldest.
  a_untracked_not_taken :
  assert property (ar_hs_i && untracked_q[ar_id_i] != '0 |-> !ar_take);
  a_retire_removed :
  assert property (r_retire |=> (valid_q & $past(r_cur)) == '0);
  // An R beat's match is the one of its first VALID cycle: a held match is a valid read, and
  // a later cycle of the beat uses it, not the payload's RID.
  a_held_match_valid :
  assert property ($onehot0(r_held_q) && ((r_held_q & ~valid_q) == '0));
  a_first_match :
  assert property (track && r_first_i |-> r_cur == r_sel);
  a_held_match_used :
  assert property (track && !r_first_i |-> r_cur == r_held_q);
  // While unsynchronised the tracker holds nothing and places nothing.
  a_unsync_empty :
  assert property (unsync_i |-> valid_q == '0 && untracked_q == '0 && r_held_q == '0 &&
                   r_cur == '0 && fault_o == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
