// sp_chk_order: the outstanding-read table (tagged by id) and the write history behind the
// orphan, id-reuse, overflow and read-after-write checks. A read's expectation is fixed at its
// grant from the newest matching write and checked at its response; the entry the response hits
// also gives the first-fault record the read's address, expectation and history age.

module sp_chk_order
  import survey_probe_pkg::*;
#(
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK    = SP_WR_TRACK
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The checks do not use the trigger input or the response window bits of the tap record.
    input  tap_t                 tap_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 raw_win_only_i,
    output logic                 orphan_o,
    output logic                 reuse_o,
    output logic                 overflow_o,
    output logic                 mismatch_o,
    // Context of this cycle's response for the first-fault record (zero when its flag is low).
    output logic                 rsp_hit_o,
    output logic                 rsp_exp_o,
    output logic [SP_ADDR_W-1:0] rsp_rd_addr_o,
    output logic [SP_DATA_W-1:0] rsp_exp_data_o,
    output logic [ SP_AGE_W-1:0] rsp_age_o
);

  if ((OUTSTANDING < 1) || (OUTSTANDING > 2 ** SP_ID_W)) begin : gen_bad_outstanding
    $fatal(1, "sp_chk_order: OUTSTANDING must be 1 to 2**SP_ID_W");
  end
  // The history age is an 8-bit field of the first-fault record.
  if ((WR_TRACK < 1) || (WR_TRACK > 2 ** SP_AGE_W)) begin : gen_bad_wr_track
    $fatal(1, "sp_chk_order: WR_TRACK must be 1 to 256");
  end

  localparam int unsigned AgeW = (WR_TRACK > 1) ? $clog2(WR_TRACK) : 1;

  // ---------------------------------------------------------------------------------------------
  // Write history, entry 0 newest: a granted write shifts in at the end of its E cycle.
  // ---------------------------------------------------------------------------------------------
  logic [WR_TRACK-1:0]                hist_valid_q;
  logic [WR_TRACK-1:0][SP_ADDR_W-1:0] hist_addr_q;
  logic [WR_TRACK-1:0][SP_DATA_W-1:0] hist_data_q;
  logic                               hist_push;
  logic [WR_TRACK-1:0]                hist_hit;

  // A write the filter leaves out still enters when its address has an entry: otherwise that
  // entry, kept across a commit that changed the filter, would stand for overwritten data.
  assign hist_push = tap_i.req && tap_i.gnt && tap_i.we
      && (!raw_win_only_i || tap_i.win_req || (|hist_hit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else if (hist_push) begin
      hist_valid_q[0] <= 1'b1;
      for (int age = 1; age < WR_TRACK; age++) begin
        hist_valid_q[age] <= hist_valid_q[age-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_push) begin
      hist_addr_q[0] <= tap_i.addr;
      hist_data_q[0] <= tap_i.wdata;
      for (int age = 1; age < WR_TRACK; age++) begin
        hist_addr_q[age] <= hist_addr_q[age-1];
        hist_data_q[age] <= hist_data_q[age-1];
      end
    end
  end

  // Entries newer than age (lower index): a constant mask per entry after unrolling.
  function automatic logic [WR_TRACK-1:0] newer_mask(int age);
    logic [WR_TRACK-1:0] mask;
    for (int other = 0; other < WR_TRACK; other++) begin
      mask[other] = (other < age);
    end
    return mask;
  endfunction

  // Lookup at a read's grant: parallel address compares, then a newest-first priority select.
  // The same compares decide whether a filtered-out write enters.
  logic [ WR_TRACK-1:0] hist_sel;
  logic                 exp_valid;
  logic [SP_DATA_W-1:0] exp_data;
  logic [     AgeW-1:0] exp_age;

  always_comb begin
    for (int age = 0; age < WR_TRACK; age++) begin
      hist_hit[age] = hist_valid_q[age] && (hist_addr_q[age] == tap_i.addr);
    end
  end

  always_comb begin
    for (int age = 0; age < WR_TRACK; age++) begin
      // A hit is selected when no newer entry hits.
      hist_sel[age] = hist_hit[age] && !(|(hist_hit & newer_mask(age)));
    end
  end

  // The selected entry's data and its age (an encode of the one-hot select, 0 without a hit).
  always_comb begin
    exp_data = '0;
    exp_age  = '0;
    for (int age = 0; age < WR_TRACK; age++) begin
      exp_data = exp_data | ({SP_DATA_W{hist_sel[age]}} & hist_data_q[age]);
      exp_age  = exp_age | ({AgeW{hist_sel[age]}} & AgeW'(age));
    end
  end

  assign exp_valid = |hist_hit;

  // ---------------------------------------------------------------------------------------------
  // Outstanding-read table
  // ---------------------------------------------------------------------------------------------
  logic [OUTSTANDING-1:0]                ent_valid_q;
  logic [OUTSTANDING-1:0]                ent_valid_d;
  logic [OUTSTANDING-1:0]                ent_has_exp_q;
  logic [OUTSTANDING-1:0][  SP_ID_W-1:0] ent_tag_q;
  logic [OUTSTANDING-1:0][SP_DATA_W-1:0] ent_exp_q;
  // The read's address and the age of the write behind its expectation feed only the
  // first-fault record.
  logic [OUTSTANDING-1:0][SP_ADDR_W-1:0] ent_addr_q;
  logic [OUTSTANDING-1:0][     AgeW-1:0] ent_age_q;

  logic                                  rd_grant;
  logic [OUTSTANDING-1:0]                rsp_hit;
  logic [OUTSTANDING-1:0]                rsp_differs;
  logic [OUTSTANDING-1:0]                req_hit;
  logic [OUTSTANDING-1:0]                reuse_sel;
  logic [OUTSTANDING-1:0]                ent_free;
  logic [OUTSTANDING-1:0]                alloc_sel;
  logic [OUTSTANDING-1:0]                ent_write;
  logic                                  any_free;
  logic                                  any_reuse;

  assign rd_grant = tap_i.req && tap_i.gnt && !tap_i.we;

  // Response: one-hot tag match; rdata against every expectation in parallel, hit selects.
  always_comb begin
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      rsp_hit[entry] = tap_i.rvalid && ent_valid_q[entry] && (ent_tag_q[entry] == tap_i.rsp_id);
      rsp_differs[entry] = ent_has_exp_q[entry] && (ent_exp_q[entry] != tap_i.rdata);
    end
  end

  assign orphan_o   = tap_i.rvalid && !(|rsp_hit);
  assign mismatch_o = |(rsp_hit & rsp_differs);

  // The hit entry's fields for the first-fault record: an AND-OR over the entries by the one-hot
  // hit, in parallel with the mismatch compare and never behind it.
  logic [OUTSTANDING-1:0] rsp_exp_hit;
  logic [  SP_ADDR_W-1:0] rsp_rd_addr;
  logic [  SP_DATA_W-1:0] rsp_exp_data;
  logic [       AgeW-1:0] rsp_age;

  assign rsp_exp_hit = rsp_hit & ent_has_exp_q;

  always_comb begin
    rsp_rd_addr  = '0;
    rsp_exp_data = '0;
    rsp_age      = '0;
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      rsp_rd_addr  = rsp_rd_addr | ({SP_ADDR_W{rsp_hit[entry]}} & ent_addr_q[entry]);
      rsp_exp_data = rsp_exp_data | ({SP_DATA_W{rsp_exp_hit[entry]}} & ent_exp_q[entry]);
      rsp_age      = rsp_age | ({AgeW{rsp_exp_hit[entry]}} & ent_age_q[entry]);
    end
  end

  assign rsp_hit_o      = |rsp_hit;
  assign rsp_exp_o      = |rsp_exp_hit;
  assign rsp_rd_addr_o  = rsp_rd_addr;
  assign rsp_exp_data_o = rsp_exp_data;
  assign rsp_age_o      = SP_AGE_W'(rsp_age);

  // Grant of a read: the retiring entry is free first, so reuse needs a hit that stays.
  always_comb begin
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      req_hit[entry] = ent_valid_q[entry] && (ent_tag_q[entry] == tap_i.id);
    end
  end

  assign reuse_sel  = req_hit & ~rsp_hit;
  assign ent_free   = ~ent_valid_q | rsp_hit;
  assign any_reuse  = |reuse_sel;
  assign any_free   = |ent_free;
  assign reuse_o    = rd_grant && any_reuse;
  assign overflow_o = rd_grant && !any_free;

  // Entries numbered below entry: a constant mask per entry after unrolling.
  function automatic logic [OUTSTANDING-1:0] lower_entries(int entry);
    logic [OUTSTANDING-1:0] mask;
    for (int other = 0; other < OUTSTANDING; other++) begin
      mask[other] = (other < entry);
    end
    return mask;
  endfunction

  // Lowest-numbered free entry, for a read that does not reuse a tracked id.
  always_comb begin
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      alloc_sel[entry] = rd_grant && !any_reuse && ent_free[entry] &&
          !(|(ent_free & lower_entries(entry)));
    end
  end

  assign ent_write   = alloc_sel | (rd_grant ? reuse_sel : '0);
  assign ent_valid_d = (ent_valid_q & ~rsp_hit) | alloc_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q   <= '0;
      ent_has_exp_q <= '0;
    end else begin
      ent_valid_q <= ent_valid_d;
      for (int entry = 0; entry < OUTSTANDING; entry++) begin
        if (ent_write[entry]) begin
          ent_has_exp_q[entry] <= exp_valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      if (ent_write[entry]) begin
        ent_tag_q[entry]  <= tap_i.id;
        ent_exp_q[entry]  <= exp_data;
        ent_addr_q[entry] <= tap_i.addr;
        ent_age_q[entry]  <= exp_age;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned NumIds = 2 ** SP_ID_W;

  function automatic int unsigned count_ids(logic [NumIds-1:0] bits);
    int unsigned ones;
    ones = 0;
    for (int id_idx = 0; id_idx < NumIds; id_idx++) begin
      ones += int'(bits[id_idx]);
    end
    return ones;
  endfunction

  // Tags are unique, so a tag match is one-hot or none, and one entry is written per cycle.
  a_rsp_hit_onehot :
  assert property ($onehot0(rsp_hit));
  a_req_hit_onehot :
  assert property ($onehot0(req_hit));
  a_one_write :
  assert property ($onehot0(ent_write));
  for (genvar first = 0; first < OUTSTANDING; first++) begin : gen_unique_tag
    for (genvar second = first + 1; second < OUTSTANDING; second++) begin : gen_pair
      a_unique_tag :
      assert property (!(ent_valid_q[first] && ent_valid_q[second]
                         && (ent_tag_q[first] == ent_tag_q[second])));
    end
  end

  // The history fills from the newest end, shifts by one at a push and holds otherwise.
  a_hist_valid_prefix :
  assert property ((hist_valid_q & (hist_valid_q + (WR_TRACK)'(1))) == '0);
  a_hist_push_newest :
  assert property (hist_push |=> hist_valid_q[0] && (hist_addr_q[0] == $past(
      tap_i.addr
  )) && (hist_data_q[0] == $past(
      tap_i.wdata
  )));
  a_hist_hold :
  assert property (!hist_push |=> $stable(
      hist_valid_q
  ) && $stable(
      hist_addr_q
  ) && $stable(
      hist_data_q
  ));
  for (genvar age = 1; age < WR_TRACK; age++) begin : gen_hist_shift
    a_hist_shift :
    assert property (hist_push |=> (hist_valid_q[age] == $past(
        hist_valid_q[age-1]
    )) && (hist_addr_q[age] == $past(
        hist_addr_q[age-1]
    )) && (hist_data_q[age] == $past(
        hist_data_q[age-1]
    )));
  end

  // Reference lookup, written the other way round: scan from the oldest entry to the newest,
  // so the last hit kept is the newest one. The priority select must agree with it.
  logic                 ref_exp_valid;
  logic [SP_DATA_W-1:0] ref_exp_data;
  logic [     AgeW-1:0] ref_exp_age;
  always_comb begin
    ref_exp_valid = 1'b0;
    ref_exp_data  = '0;
    ref_exp_age   = '0;
    for (int age = WR_TRACK - 1; age >= 0; age--) begin
      if (hist_valid_q[age] && (hist_addr_q[age] == tap_i.addr)) begin
        ref_exp_valid = 1'b1;
        ref_exp_data  = hist_data_q[age];
        ref_exp_age   = AgeW'(age);
      end
    end
  end
  a_hist_sel_onehot :
  assert property ($onehot0(hist_sel) && ((|hist_sel) == exp_valid));
  a_ref_lookup :
  assert property ((exp_valid == ref_exp_valid) && (exp_data == ref_exp_data)
                   && (exp_age == ref_exp_age));
  // The age of a hit names an entry of the history; without a hit it is 0.
  a_age_in_history :
  assert property (32'(exp_age) < WR_TRACK && (exp_valid || (exp_age == '0)));

  // Reference table, kept per id from the handshakes alone (no entries, no tags). The four
  // faults follow from it by the specification's rules, and the entry table must hold exactly
  // its outstanding ids. Reset clears it, so it holds from any initial state.
  logic [NumIds-1:0]                ref_out_q;
  logic [NumIds-1:0]                ref_out_d;
  logic [NumIds-1:0]                ref_stay;
  logic [NumIds-1:0]                ref_has_q;
  logic [NumIds-1:0][SP_DATA_W-1:0] ref_exp_q;
  logic [NumIds-1:0][SP_ADDR_W-1:0] ref_addr_q;
  logic [NumIds-1:0][     AgeW-1:0] ref_age_q;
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
    ref_orphan = tap_i.rvalid && !ref_out_q[tap_i.rsp_id];
    ref_mismatch = tap_i.rvalid && ref_out_q[tap_i.rsp_id] && ref_has_q[tap_i.rsp_id]
        && (ref_exp_q[tap_i.rsp_id] != tap_i.rdata);
    ref_reuse = rd_grant && ref_stay[tap_i.id];
    ref_overflow = rd_grant && (count_ids(ref_stay) >= OUTSTANDING);
    ref_track = rd_grant && (ref_reuse || !ref_overflow);
    ref_out_d = ref_stay;
    if (ref_track) begin
      ref_out_d[tap_i.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_out_q <= '0;
    end else begin
      ref_out_q <= ref_out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_track) begin
      ref_has_q[tap_i.id]  <= ref_exp_valid;
      ref_exp_q[tap_i.id]  <= ref_exp_data;
      ref_addr_q[tap_i.id] <= tap_i.addr;
      ref_age_q[tap_i.id]  <= ref_exp_age;
    end
  end

  a_ref_orphan :
  assert property (orphan_o == ref_orphan);
  a_ref_reuse :
  assert property (reuse_o == ref_reuse);
  a_ref_overflow :
  assert property (overflow_o == ref_overflow);
  a_ref_mismatch :
  assert property (mismatch_o == ref_mismatch);

  // First-fault context against the reference table: the response's read address when it hits
  // a tracked read, the expectation and its age when that read has one, zero otherwise.
  logic ref_hit;
  logic ref_exp;
  assign ref_hit = tap_i.rvalid && ref_out_q[tap_i.rsp_id];
  assign ref_exp = ref_hit && ref_has_q[tap_i.rsp_id];
  a_ref_rsp_hit :
  assert property (rsp_hit_o == ref_hit && rsp_exp_o == ref_exp);
  a_ref_rd_addr :
  assert property (rsp_rd_addr_o == (ref_hit ? ref_addr_q[tap_i.rsp_id] : '0));
  a_ref_exp_data :
  assert property (rsp_exp_data_o == (ref_exp ? ref_exp_q[tap_i.rsp_id] : '0));
  a_ref_age :
  assert property (rsp_age_o == (ref_exp ? SP_AGE_W'(ref_age_q[tap_i.rsp_id]) : '0));
  // The flags nest: an expectation needs a hit, a hit needs a response.
  a_rsp_flags_nest :
  assert property ((!rsp_exp_o || rsp_hit_o) && (!rsp_hit_o || tap_i.rvalid));
  for (genvar id_idx = 0; id_idx < NumIds; id_idx++) begin : gen_ref_table
    logic held;
    always_comb begin
      held = 1'b0;
      for (int entry = 0; entry < OUTSTANDING; entry++) begin
        held = held || (ent_valid_q[entry] && (ent_tag_q[entry] == SP_ID_W'(id_idx)));
      end
    end
    a_ref_table :
    assert property (held == ref_out_q[id_idx]);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
