// sp_order_props: sp_chk_order against a per-id reference (outstanding flag, expectation, read
// address and history age per id, and a plain write history): the four faults, the response's
// first-fault context and unique tags; and against the newest granted write to each address,
// kept with no history, so that a read returning that write's data is never flagged. Bound into
// the unit; the entry and history invariants make both sets inductive.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_order_props
  import survey_probe_pkg::*;
#(
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK    = SP_WR_TRACK,
    // width of the unit's stored history age
    parameter int unsigned AGE_W       = (WR_TRACK > 1) ? $clog2(WR_TRACK) : 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input tap_t                                  tap_i,
    input logic                                  raw_win_only_i,
    input logic                                  orphan_o,
    input logic                                  reuse_o,
    input logic                                  overflow_o,
    input logic                                  mismatch_o,
    // the response's context for the first-fault record
    input logic                                  rsp_hit_o,
    input logic                                  rsp_exp_o,
    input logic [  SP_ADDR_W-1:0]                rsp_rd_addr_o,
    input logic [  SP_DATA_W-1:0]                rsp_exp_data_o,
    input logic [   SP_AGE_W-1:0]                rsp_age_o,
    // state of the unit
    input logic [   WR_TRACK-1:0]                hist_valid_q,
    input logic [   WR_TRACK-1:0][SP_ADDR_W-1:0] hist_addr_q,
    input logic [   WR_TRACK-1:0][SP_DATA_W-1:0] hist_data_q,
    input logic [OUTSTANDING-1:0]                ent_valid_q,
    input logic [OUTSTANDING-1:0]                ent_has_exp_q,
    input logic [OUTSTANDING-1:0][  SP_ID_W-1:0] ent_tag_q,
    input logic [OUTSTANDING-1:0][SP_DATA_W-1:0] ent_exp_q,
    input logic [OUTSTANDING-1:0][SP_ADDR_W-1:0] ent_addr_q,
    input logic [OUTSTANDING-1:0][    AGE_W-1:0] ent_age_q,
    // the lookup at a read's grant
    input logic                                  exp_valid,
    input logic [  SP_DATA_W-1:0]                exp_data
);

  localparam int unsigned NumIds = 2 ** SP_ID_W;
  localparam int unsigned CountW = $clog2(NumIds + 1);
  localparam int unsigned AgeW = AGE_W;

  // -------------------------------------------------------------------------------------------
  // Reference write history: the last WR_TRACK granted writes that entered, newest first. A
  // write enters when the filter is off, when it is in the window, or when its address already
  // has an entry (so that entry never outlives a newer write to its address).
  // -------------------------------------------------------------------------------------------
  logic                                wr_grant;
  logic                                wr_enter;
  logic                                rd_grant;
  logic [ WR_TRACK-1:0]                ref_hvalid_q;
  logic [ WR_TRACK-1:0][SP_ADDR_W-1:0] ref_haddr_q;
  logic [ WR_TRACK-1:0][SP_DATA_W-1:0] ref_hdata_q;
  logic                                ref_hit;  // the history holds tap_i.addr
  logic [SP_DATA_W-1:0]                ref_word;
  logic [     AgeW-1:0]                ref_word_age;  // its age (0 newest), 0 without a hit

  assign wr_grant = tap_i.req && tap_i.gnt && tap_i.we;
  assign wr_enter = wr_grant && (!raw_win_only_i || tap_i.win_req || ref_hit);
  assign rd_grant = tap_i.req && tap_i.gnt && !tap_i.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_hvalid_q <= '0;
    end else if (wr_enter) begin
      for (int age = WR_TRACK - 1; age > 0; age--) begin
        ref_hvalid_q[age] <= ref_hvalid_q[age-1];
      end
      ref_hvalid_q[0] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_enter) begin
      for (int age = WR_TRACK - 1; age > 0; age--) begin
        ref_haddr_q[age] <= ref_haddr_q[age-1];
        ref_hdata_q[age] <= ref_hdata_q[age-1];
      end
      ref_haddr_q[0] <= tap_i.addr;
      ref_hdata_q[0] <= tap_i.wdata;
    end
  end

  // Newest matching write: the first hit from the newest end.
  always_comb begin
    ref_hit      = 1'b0;
    ref_word     = '0;
    ref_word_age = '0;
    for (int age = 0; age < WR_TRACK; age++) begin
      if (!ref_hit && ref_hvalid_q[age] && ref_haddr_q[age] == tap_i.addr) begin
        ref_hit      = 1'b1;
        ref_word     = ref_hdata_q[age];
        ref_word_age = AgeW'(age);
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Newest granted write per address since reset, with no filter, no depth and no order of
  // entries: the rule itself. The proof watches one free address, held constant; simulation
  // watches every address.
  // -------------------------------------------------------------------------------------------
  logic                                cur_watch;  // tap_i.addr is watched
  logic                                cur_known;  // a write to it was granted since reset
  logic [SP_DATA_W-1:0]                cur_word;  // the newest one's data
  logic [ WR_TRACK-1:0]                hent_watch;  // the same for each history entry's address
  logic [ WR_TRACK-1:0]                hent_known;
  logic [ WR_TRACK-1:0][SP_DATA_W-1:0] hent_word;

`ifdef FORMAL
  // The proof starts in reset (assumed below). The watched address is the tapped address of
  // that first step, held: one free value for the whole run (read_slang would tie an undriven
  // variable to x, not leave it free).
  logic                 f_started = 1'b0;
  logic [SP_ADDR_W-1:0] f_addr;
  logic                 f_known_q;
  logic [SP_DATA_W-1:0] f_word_q;
  logic                 f_filtered_q;  // that write was one the filter leaves out

  always_ff @(posedge clk_i) begin
    f_started <= 1'b1;
    if (!f_started) begin
      f_addr <= tap_i.addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_known_q <= 1'b0;
    end else if (wr_grant && tap_i.addr == f_addr) begin
      f_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_grant && tap_i.addr == f_addr) begin
      f_word_q     <= tap_i.wdata;
      f_filtered_q <= raw_win_only_i && !tap_i.win_req;
    end
  end

  always_comb begin
    cur_watch = tap_i.addr == f_addr;
    cur_known = f_known_q;
    cur_word  = f_word_q;
    for (int age = 0; age < WR_TRACK; age++) begin
      hent_watch[age] = hist_addr_q[age] == f_addr;
      hent_known[age] = f_known_q;
      hent_word[age]  = f_word_q;
    end
  end
`else
  localparam int unsigned NumAddrs = 2 ** SP_ADDR_W;

  logic                 sim_known_q[NumAddrs];
  logic [SP_DATA_W-1:0] sim_word_q [NumAddrs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int addr = 0; addr < NumAddrs; addr++) begin
        sim_known_q[addr] <= 1'b0;
      end
    end else if (wr_grant) begin
      sim_known_q[tap_i.addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_grant) begin
      sim_word_q[tap_i.addr] <= tap_i.wdata;
    end
  end

  always_comb begin
    cur_watch = 1'b1;
    cur_known = sim_known_q[tap_i.addr];
    cur_word  = sim_word_q[tap_i.addr];
    for (int age = 0; age < WR_TRACK; age++) begin
      hent_watch[age] = 1'b1;
      hent_known[age] = sim_known_q[hist_addr_q[age]];
      hent_word[age]  = sim_word_q[hist_addr_q[age]];
    end
  end
`endif

  // Per id: its read was of a watched address (cleared by its response), and the newest write
  // to that address at the read's grant, if any.
  logic [NumIds-1:0]                rd_watch_q;
  logic [NumIds-1:0]                rd_known_q;
  logic [NumIds-1:0][SP_DATA_W-1:0] rd_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_watch_q <= '0;
    end else begin
      // A response and a grant with the same id in one cycle: the grant is the newer read.
      if (tap_i.rvalid) begin
        rd_watch_q[tap_i.rsp_id] <= 1'b0;
      end
      if (rd_grant) begin
        rd_watch_q[tap_i.id] <= cur_watch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_grant) begin
      rd_known_q[tap_i.id] <= cur_known;
      rd_word_q[tap_i.id]  <= cur_word;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Reference table per id
  // -------------------------------------------------------------------------------------------
  logic [NumIds-1:0]                ref_out_q;
  logic [NumIds-1:0]                ref_has_q;
  logic [NumIds-1:0][SP_DATA_W-1:0] ref_exp_q;
  logic [NumIds-1:0][SP_ADDR_W-1:0] ref_addr_q;  // the read's address
  logic [NumIds-1:0][     AgeW-1:0] ref_age_q;  // the age of the write behind the expectation
  logic [NumIds-1:0]                ref_stay;  // outstanding through the cycle
  logic [CountW-1:0]                ref_stay_count;
  logic                             ref_orphan;
  logic                             ref_reuse;
  logic                             ref_overflow;
  logic                             ref_mismatch;
  logic                             ref_track;

  always_comb begin
    ref_stay = ref_out_q;
    if (tap_i.rvalid) begin
      ref_stay[tap_i.rsp_id] = 1'b0;
    end
    ref_stay_count = '0;
    for (int id_idx = 0; id_idx < NumIds; id_idx++) begin
      ref_stay_count = ref_stay_count + CountW'(ref_stay[id_idx]);
    end
  end

  assign ref_orphan = tap_i.rvalid && !ref_out_q[tap_i.rsp_id];
  assign ref_mismatch = tap_i.rvalid && ref_out_q[tap_i.rsp_id] && ref_has_q[tap_i.rsp_id]
      && (ref_exp_q[tap_i.rsp_id] != tap_i.rdata);
  assign ref_reuse = rd_grant && ref_stay[tap_i.id];
  assign ref_overflow = rd_grant && (32'(ref_stay_count) >= OUTSTANDING);
  assign ref_track = rd_grant && (ref_reuse || !ref_overflow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_out_q <= '0;
    end else begin
      ref_out_q <= ref_stay;
      if (ref_track) begin
        ref_out_q[tap_i.id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_track) begin
      ref_has_q[tap_i.id]  <= ref_hit;
      ref_exp_q[tap_i.id]  <= ref_word;
      ref_addr_q[tap_i.id] <= tap_i.addr;
      ref_age_q[tap_i.id]  <= ref_word_age;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------------------------
  logic p_orphan;
  logic p_reuse;
  logic p_overflow;
  logic p_mismatch;
  logic p_tags_unique;
  logic p_table_is_ref;  // the entries hold exactly the outstanding ids
  logic p_entries_match;  // each entry's expectation is its id's
  logic p_history_match;
  logic p_rsp_context;  // the response's first-fault context is that of its id's read

  assign p_orphan   = orphan_o == ref_orphan;
  assign p_reuse    = reuse_o == ref_reuse;
  assign p_overflow = overflow_o == ref_overflow;
  assign p_mismatch = mismatch_o == ref_mismatch;

  always_comb begin
    p_tags_unique = 1'b1;
    for (int first = 0; first < OUTSTANDING; first++) begin
      for (int second = first + 1; second < OUTSTANDING; second++) begin
        if (ent_valid_q[first] && ent_valid_q[second] && ent_tag_q[first] == ent_tag_q[second])
        begin
          p_tags_unique = 1'b0;
        end
      end
    end
  end

  always_comb begin
    logic held;
    p_table_is_ref = 1'b1;
    for (int id_idx = 0; id_idx < NumIds; id_idx++) begin
      held = 1'b0;
      for (int entry = 0; entry < OUTSTANDING; entry++) begin
        held = held || (ent_valid_q[entry] && 32'(ent_tag_q[entry]) == id_idx);
      end
      if (held != ref_out_q[id_idx]) begin
        p_table_is_ref = 1'b0;
      end
    end
  end

  always_comb begin
    p_entries_match = 1'b1;
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      if (ent_valid_q[entry] && ((ent_has_exp_q[entry] != ref_has_q[ent_tag_q[entry]])
          || (ent_addr_q[entry] != ref_addr_q[ent_tag_q[entry]])
          || (ent_has_exp_q[entry] && ent_exp_q[entry] != ref_exp_q[ent_tag_q[entry]])
          || (ent_has_exp_q[entry] && ent_age_q[entry] != ref_age_q[ent_tag_q[entry]]))) begin
        p_entries_match = 1'b0;
      end
    end
  end

  logic ref_rsp_hit;
  logic ref_rsp_exp;

  assign ref_rsp_hit = tap_i.rvalid && ref_out_q[tap_i.rsp_id];
  assign ref_rsp_exp = ref_rsp_hit && ref_has_q[tap_i.rsp_id];
  assign p_rsp_context = (rsp_hit_o == ref_rsp_hit) && (rsp_exp_o == ref_rsp_exp)
      && (rsp_rd_addr_o == (ref_rsp_hit ? ref_addr_q[tap_i.rsp_id] : '0))
      && (rsp_exp_data_o == (ref_rsp_exp ? ref_exp_q[tap_i.rsp_id] : '0))
      && (rsp_age_o == (ref_rsp_exp ? SP_AGE_W'(ref_age_q[tap_i.rsp_id]) : '0));

  always_comb begin
    p_history_match = hist_valid_q == ref_hvalid_q;
    for (int age = 0; age < WR_TRACK; age++) begin
      if (ref_hvalid_q[age] && (hist_addr_q[age] != ref_haddr_q[age]
                                || hist_data_q[age] != ref_hdata_q[age])) begin
        p_history_match = 1'b0;
      end
    end
  end

  // Against the newest write, not the reference history: what the reads see, whatever the
  // filter, the window and the entries. The second makes the first inductive; the third
  // carries it from the grant to the response, where the fourth is the rule itself.
  logic p_expect_newest;  // a watched read's expectation at its grant is the newest write's data
  logic p_hist_newest;  // so is the newest history entry of a watched address
  logic p_entry_newest;  // an entry's expectation is the newest write's data at its read's grant
  logic p_rsp_newest;  // a response carrying that data (or any, without one) is not flagged

  assign p_expect_newest = !(rd_grant && cur_watch && exp_valid)
      || (cur_known && exp_data == cur_word);

  always_comb begin
    logic newer_hit;
    p_hist_newest = 1'b1;
    for (int age = 0; age < WR_TRACK; age++) begin
      newer_hit = 1'b0;
      for (int newer = 0; newer < age; newer++) begin
        newer_hit = newer_hit || (hist_valid_q[newer] && hist_addr_q[newer] == hist_addr_q[age]);
      end
      if (hist_valid_q[age] && hent_watch[age] && !newer_hit
          && !(hent_known[age] && hist_data_q[age] == hent_word[age])) begin
        p_hist_newest = 1'b0;
      end
    end
  end

  always_comb begin
    p_entry_newest = 1'b1;
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      if (ent_valid_q[entry] && ent_has_exp_q[entry] && rd_watch_q[ent_tag_q[entry]]
          && !(rd_known_q[ent_tag_q[entry]] && ent_exp_q[entry] == rd_word_q[ent_tag_q[entry]]))
      begin
        p_entry_newest = 1'b0;
      end
    end
  end

  assign p_rsp_newest = !(tap_i.rvalid && rd_watch_q[tap_i.rsp_id]
      && (!rd_known_q[tap_i.rsp_id] || tap_i.rdata == rd_word_q[tap_i.rsp_id])) || !mismatch_o;

`ifdef FORMAL
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (p_orphan);
      assert (p_reuse);
      assert (p_overflow);
      assert (p_mismatch);
      assert (p_tags_unique);
      assert (p_table_is_ref);
      assert (p_entries_match);
      assert (p_history_match);
      assert (p_rsp_context);
      assert (p_expect_newest);
      assert (p_hist_newest);
      assert (p_entry_newest);
      assert (p_rsp_newest);
    end
  end
  // Reachability, for the cover run: each fault, a response in its own read's grant cycle, an
  // overflow without reuse where the table is smaller than the id space, a read of the watched
  // address expecting a write the filter left out, and a checked response with its data.
  always_comb begin
    if (rst_ni) begin
      cover (mismatch_o);
      cover (reuse_o);
      cover (orphan_o && rd_grant && (tap_i.id == tap_i.rsp_id));
      cover (rsp_exp_o && (32'(rsp_age_o) == WR_TRACK - 1));
      cover (rd_grant && cur_watch && exp_valid && f_filtered_q);
      cover (rsp_exp_o && rd_watch_q[tap_i.rsp_id] && (tap_i.rdata == rd_word_q[tap_i.rsp_id]));
    end
  end
  if (OUTSTANDING < NumIds) begin : gen_cover_overflow
    always_comb begin
      if (rst_ni) begin
        cover (overflow_o && !reuse_o);
      end
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Random initial state may meet the first edge before the bench drives the reset: the
  // properties are checked from the second edge of each attempt on.
  a_order_orphan :
  assert property (##1 p_orphan);
  a_order_reuse :
  assert property (##1 p_reuse);
  a_order_overflow :
  assert property (##1 p_overflow);
  a_order_mismatch :
  assert property (##1 p_mismatch);
  a_order_tags_unique :
  assert property (##1 p_tags_unique);
  a_order_table_is_ref :
  assert property (##1 p_table_is_ref);
  a_order_entries_match :
  assert property (##1 p_entries_match);
  a_order_history_match :
  assert property (##1 p_history_match);
  a_order_rsp_context :
  assert property (##1 p_rsp_context);
  a_order_expect_newest :
  assert property (##1 p_expect_newest);
  a_order_hist_newest :
  assert property (##1 p_hist_newest);
  a_order_entry_newest :
  assert property (##1 p_entry_newest);
  a_order_rsp_newest :
  assert property (##1 p_rsp_newest);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
