// sp_checker_bank: the watched-port checkers, their enables, and the fault status kept for
// software (sticky bits, saturating event counters, first-fault record) and the fault pin.

module sp_checker_bank
  import survey_probe_pkg::*;
#(
    parameter int unsigned OUTSTANDING = SP_OUTSTANDING,
    parameter int unsigned WR_TRACK    = SP_WR_TRACK,
    parameter int unsigned MAX_GNT_LAT = SP_MAX_GNT_LAT
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  tap_t                             tap_i,
    // verilator lint_off UNUSEDSIGNAL
    // The bank reads the fault enables, the grant-latency limit and the history scope of the
    // active configuration.
    input  cfg_t                             cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [    SP_TIME_W-1:0] ts_i,
    input  logic                             clear_i,
    input  logic         [SP_NUM_FAULTS-1:0] sticky_clr_i,
    output logic         [SP_NUM_FAULTS-1:0] fault_o,
    output bank_status_t                     status_o,
    output logic                             fault_pin_o
);

  if ((OUTSTANDING < 1) || (OUTSTANDING > 2 ** SP_ID_W)) begin : gen_bad_outstanding
    $fatal(1, "sp_checker_bank: OUTSTANDING must be 1 to 2**SP_ID_W");
  end
  if ((WR_TRACK < 1) || (WR_TRACK > 2 ** SP_AGE_W)) begin : gen_bad_wr_track
    $fatal(1, "sp_checker_bank: WR_TRACK must be 1 to 256 (8-bit history age)");
  end
  if ((MAX_GNT_LAT < 1) || (MAX_GNT_LAT > 65535)) begin : gen_bad_max_gnt_lat
    $fatal(1, "sp_checker_bank: MAX_GNT_LAT must be 1 to 65535");
  end

  localparam logic [SP_EVT_W-1:0] CountMax = '1;

  // ---------------------------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------------------------
  logic [SP_NUM_FAULTS-1:0] raw_fault;
  logic                     rsp_hit;
  logic                     rsp_exp;
  logic [    SP_ADDR_W-1:0] rsp_rd_addr;
  logic [    SP_DATA_W-1:0] rsp_exp_data;
  logic [     SP_AGE_W-1:0] rsp_age;

  sp_chk_req_stable u_req_stable (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .tap_i  (tap_i),
      .fault_o(raw_fault[FAULT_REQ_UNSTABLE])
  );

  sp_chk_gnt_lat #(
      .MAX_GNT_LAT(MAX_GNT_LAT)
  ) u_gnt_lat (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tap_i.req),
      .gnt_i  (tap_i.gnt),
      .limit_i(cfg_i.gnt_limit),
      .fault_o(raw_fault[FAULT_GNT_TIMEOUT])
  );

  sp_chk_order #(
      .OUTSTANDING(OUTSTANDING),
      .WR_TRACK   (WR_TRACK)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tap_i         (tap_i),
      .raw_win_only_i(cfg_i.raw_win_only),
      .orphan_o      (raw_fault[FAULT_ORPHAN_RSP]),
      .reuse_o       (raw_fault[FAULT_ID_REUSE]),
      .overflow_o    (raw_fault[FAULT_OUTSTANDING_OVF]),
      .mismatch_o    (raw_fault[FAULT_RAW_MISMATCH]),
      .rsp_hit_o     (rsp_hit),
      .rsp_exp_o     (rsp_exp),
      .rsp_rd_addr_o (rsp_rd_addr),
      .rsp_exp_data_o(rsp_exp_data),
      .rsp_age_o     (rsp_age)
  );

  // A disabled checker keeps its state and only stops reporting.
  assign fault_o = raw_fault & cfg_i.fault_en;

  // ---------------------------------------------------------------------------------------------
  // Status: a fault in the cycle of a clear is kept (set wins over clear).
  // ---------------------------------------------------------------------------------------------
  logic         [SP_NUM_FAULTS-1:0]               sticky_q;
  logic         [SP_NUM_FAULTS-1:0]               sticky_d;
  logic         [SP_NUM_FAULTS-1:0]               sticky_clr;
  logic         [SP_NUM_FAULTS-1:0][SP_EVT_W-1:0] count_q;
  logic         [SP_NUM_FAULTS-1:0][SP_EVT_W-1:0] count_d;
  first_fault_t                                   first_q;
  first_fault_t                                   first_d;
  first_fault_t                                   first_seen;  // this cycle's context
  logic                                           first_load;
  logic                                           any_fault;

  assign any_fault  = |fault_o;
  assign sticky_clr = clear_i ? '1 : sticky_clr_i;
  assign sticky_d   = (sticky_q & ~sticky_clr) | fault_o;

  // The increment runs in parallel with the checkers; the fault bit only selects it.
  always_comb begin
    for (int code = 0; code < SP_NUM_FAULTS; code++) begin
      count_d[code] = clear_i ? '0 : count_q[code];
      if (fault_o[code] && (clear_i || (count_q[code] != CountMax))) begin
        count_d[code] = clear_i ? SP_EVT_W'(1) : count_q[code] + SP_EVT_W'(1);
      end
    end
  end

  // The record of this cycle is assembled from the tap flops, the time and the order checker's
  // entry select, none of which waits for the fault vector; the vector only enables the load.
  always_comb begin
    first_seen           = '0;
    first_seen.valid     = 1'b1;
    first_seen.fault     = fault_o;
    first_seen.ts        = ts_i;
    first_seen.req_id    = tap_i.id;
    first_seen.rsp_id    = tap_i.rsp_id;
    first_seen.addr      = tap_i.addr;
    first_seen.rsp_valid = tap_i.rvalid;
    first_seen.rsp_hit   = rsp_hit;
    first_seen.rsp_exp   = rsp_exp;
    first_seen.rd_addr   = rsp_rd_addr;
    first_seen.rdata     = tap_i.rvalid ? tap_i.rdata : '0;
    first_seen.exp_data  = rsp_exp_data;
    first_seen.age       = rsp_age;
  end

  assign first_load = any_fault && (clear_i || !first_q.valid);
  assign first_d    = first_load ? first_seen : (clear_i ? '0 : first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q    <= '0;
      count_q     <= '0;
      first_q     <= '0;
      fault_pin_o <= 1'b0;
    end else begin
      sticky_q    <= sticky_d;
      count_q     <= count_d;
      first_q     <= first_d;
      fault_pin_o <= |(sticky_d & cfg_i.fault_en);
    end
  end

  always_comb begin
    status_o        = '0;
    status_o.sticky = sticky_q;
    status_o.count  = count_q;
    status_o.first  = first_q;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Only enabled faults leave the bank.
  a_fault_enabled :
  assert property ((fault_o & ~cfg_i.fault_en) == '0);

  // Checker handshakes: a response fault needs a response, a grant fault a read's grant, a
  // timeout an ungranted request.
  a_orphan_needs_rsp :
  assert property (raw_fault[FAULT_ORPHAN_RSP] |-> tap_i.rvalid);
  a_mismatch_needs_rsp :
  assert property (raw_fault[FAULT_RAW_MISMATCH] |-> tap_i.rvalid);
  a_reuse_needs_read_grant :
  assert property (raw_fault[FAULT_ID_REUSE] |-> tap_i.req && tap_i.gnt && !tap_i.we);
  a_overflow_needs_read_grant :
  assert property (raw_fault[FAULT_OUTSTANDING_OVF] |-> tap_i.req && tap_i.gnt && !tap_i.we);
  a_timeout_needs_wait :
  assert property (raw_fault[FAULT_GNT_TIMEOUT] |-> tap_i.req && !tap_i.gnt);

  // Sticky bits: a fault sets its bit; a bit rises only by a fault; it falls only by a clear.
  a_sticky_set :
  assert property (1'b1 |=> (($past(fault_o) & ~sticky_q) == '0));
  a_sticky_rise_needs_fault :
  assert property (1'b1 |=> ((sticky_q & ~$past(sticky_q) & ~$past(fault_o)) == '0));
  a_sticky_fall_needs_clear :
  assert property (1'b1 |=> ((~sticky_q & $past(sticky_q) & ~$past(sticky_clr)) == '0));

  // Counters saturate, move by at most one per cycle, and count every enabled fault.
  logic [SP_NUM_FAULTS-1:0] count_up;
  always_comb begin
    for (int code = 0; code < SP_NUM_FAULTS; code++) begin
      count_up[code] = fault_o[code] && (count_q[code] != CountMax);
    end
  end
  for (genvar code = 0; code < SP_NUM_FAULTS; code++) begin : gen_count_asserts
    a_count_no_wrap :
    assert property (!clear_i && (count_q[code] == CountMax) |=> count_q[code] == CountMax);
    a_count_hold :
    assert property (!clear_i && !fault_o[code] |=> $stable(count_q[code]));
    a_count_up :
    assert property (!clear_i && count_up[code] |=> count_q[code] == $past(count_q[code]) + 1'b1);
    a_count_clear :
    assert property (clear_i |=> count_q[code] == SP_EVT_W'($past(fault_o[code])));
  end

  // First-fault record: valid once a fault has been seen; its vector is never empty.
  a_first_valid_after_fault :
  assert property (any_fault |=> first_q.valid);
  a_first_fault_nonzero :
  assert property (first_q.valid |-> (first_q.fault != '0));
  a_first_held :
  assert property (first_q.valid && !clear_i |=> $stable(first_q));
  // The record a first fault leaves: the cycle's context, taken field by field from the inputs
  // (the response data only with rvalid).
  localparam int unsigned ContextW = SP_NUM_FAULTS + SP_TIME_W + 2 * SP_ID_W + 2 * SP_ADDR_W
                                     + 2 * SP_DATA_W + 3 + SP_AGE_W;
  logic [ContextW-1:0] context_now;
  logic [ContextW-1:0] context_kept;
  assign context_now = {
    fault_o,
    ts_i,
    tap_i.id,
    tap_i.rsp_id,
    tap_i.addr,
    tap_i.rvalid,
    rsp_hit,
    rsp_exp,
    rsp_rd_addr,
    tap_i.rvalid ? tap_i.rdata : '0,
    rsp_exp_data,
    rsp_age
  };
  assign context_kept = {
    first_q.fault,
    first_q.ts,
    first_q.req_id,
    first_q.rsp_id,
    first_q.addr,
    first_q.rsp_valid,
    first_q.rsp_hit,
    first_q.rsp_exp,
    first_q.rd_addr,
    first_q.rdata,
    first_q.exp_data,
    first_q.age
  };
  a_first_captures :
  assert property (any_fault && (clear_i || !first_q.valid) |=>
      first_q.valid && (context_kept == $past(
      context_now
  )));
  a_first_cleared :
  assert property (clear_i && !any_fault |=> first_q == '0);
  // The record's response fields: the flags nest, and each field is zero when its flag is low;
  // an empty record is all zero.
  a_first_flags_nest :
  assert property ((!first_q.rsp_exp || first_q.rsp_hit) && (!first_q.rsp_hit || first_q.rsp_valid));
  a_first_rdata_zero :
  assert property (!first_q.rsp_valid |-> first_q.rdata == '0);
  a_first_rd_addr_zero :
  assert property (!first_q.rsp_hit |-> first_q.rd_addr == '0);
  a_first_exp_zero :
  assert property (!first_q.rsp_exp |-> (first_q.exp_data == '0) && (first_q.age == '0));
  a_first_empty_zero :
  assert property (!first_q.valid |-> first_q == '0);
  // A RAW_MISMATCH first fault names a read with an expectation that differs from the data.
  a_first_mismatch_context :
  assert property (first_q.valid && first_q.fault[FAULT_RAW_MISMATCH] |->
      first_q.rsp_exp && (first_q.exp_data != first_q.rdata));

  // The fault pin is the enabled sticky state after the update.
  a_pin_follows_sticky :
  assert property (1'b1 |=> fault_pin_o == |(sticky_q & $past(cfg_i.fault_en)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
