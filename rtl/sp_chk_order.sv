// sp_chk_order: the outstanding-read table (tagged by id) and the write history behind the
// orphan, id-reuse, overflow and read-after-write checks. A read's expectation is fixed at its
// grant from the newest matching write and checked at its response.

module sp_chk_order
  import survey_probe_pkg::*;
#(
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK    = SP_WR_TRACK
) (
    input  logic clk_i,
    input  logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The checks do not use the trigger input or the response window bits of the tap record.
    input  tap_t tap_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic raw_win_only_i,
    output logic orphan_o,
    output logic reuse_o,
    output logic overflow_o,
    output logic mismatch_o
);

  // ---------------------------------------------------------------------------------------------
  // Write history, entry 0 newest: a granted write shifts in at the end of its E cycle.
  // ---------------------------------------------------------------------------------------------
  logic [WR_TRACK-1:0]                hist_valid_q;
  logic [WR_TRACK-1:0][SP_ADDR_W-1:0] hist_addr_q;
  logic [WR_TRACK-1:0][SP_DATA_W-1:0] hist_data_q;
  logic                               hist_push;

  assign hist_push = tap_i.req && tap_i.gnt && tap_i.we && (!raw_win_only_i || tap_i.win_req);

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
  logic [ WR_TRACK-1:0] hist_hit;
  logic [ WR_TRACK-1:0] hist_sel;
  logic                 exp_valid;
  logic [SP_DATA_W-1:0] exp_data;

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

  always_comb begin
    exp_data = '0;
    for (int age = 0; age < WR_TRACK; age++) begin
      exp_data = exp_data | ({SP_DATA_W{hist_sel[age]}} & hist_data_q[age]);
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
        ent_tag_q[entry] <= tap_i.id;
        ent_exp_q[entry] <= exp_data;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  function automatic int unsigned count_ones(logic [OUTSTANDING-1:0] bits);
    int unsigned ones;
    ones = 0;
    for (int entry = 0; entry < OUTSTANDING; entry++) begin
      ones += int'(bits[entry]);
    end
    return ones;
  endfunction

  // Tags are unique, so a tag match is one-hot or none.
  a_rsp_hit_onehot :
  assert property ($onehot0(rsp_hit));
  a_req_hit_onehot :
  assert property ($onehot0(req_hit));
  for (genvar first = 0; first < OUTSTANDING; first++) begin : gen_unique_tag
    for (genvar second = first + 1; second < OUTSTANDING; second++) begin : gen_pair
      a_unique_tag :
      assert property (!(ent_valid_q[first] && ent_valid_q[second]
                         && (ent_tag_q[first] == ent_tag_q[second])));
    end
  end

  // At most one entry is written per cycle, only at a read's grant; retire only at a response.
  a_one_write :
  assert property ($onehot0(ent_write));
  a_write_needs_grant :
  assert property ((|ent_write) |-> rd_grant);
  a_retire_needs_response :
  assert property ((|rsp_hit) |-> tap_i.rvalid);

  // A tracked read is written unless the table overflows without reuse.
  a_read_tracked :
  assert property ((rd_grant && !(overflow_o && !reuse_o)) |-> (|ent_write));

  // Table count moves by at most one per cycle and overflow means a full table.
  int unsigned table_count;
  assign table_count = count_ones(ent_valid_q);
  a_count_rise :
  assert property (1'b1 |=> table_count <= $past(table_count) + 1);
  a_count_fall :
  assert property (1'b1 |=> table_count + 1 >= $past(table_count));
  a_overflow_full :
  assert property (overflow_o |-> (&ent_valid_q) && !(|rsp_hit));

  // An expectation needs a history hit, and the select is one-hot among the hits.
  a_hist_sel_onehot :
  assert property ($onehot0(hist_sel) && ((|hist_sel) == exp_valid));

  // A response is either an orphan or retires exactly one entry.
  a_orphan_exclusive :
  assert property (!(orphan_o && mismatch_o));

  // The history fills from the newest end.
  a_hist_valid_prefix :
  assert property ((hist_valid_q & (hist_valid_q + (WR_TRACK)'(1))) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
