// sp_chk_req_stable: a request not granted must come back next cycle unchanged (we, addr, id,
// and wdata for a write). Keeps the last pending request and compares it with the tapped one.

module sp_chk_req_stable
  import survey_probe_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The check reads only the request fields and the grant of the tap record.
    input  tap_t tap_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic fault_o
);

  logic                 pending_q;
  logic                 pending_d;
  logic                 we_q;
  logic [SP_ADDR_W-1:0] addr_q;
  logic [SP_DATA_W-1:0] wdata_q;
  logic [  SP_ID_W-1:0] id_q;
  logic                 changed;

  assign changed = !tap_i.req
                || (tap_i.we != we_q)
                || (tap_i.addr != addr_q)
                || (tap_i.id != id_q)
                || (we_q && (tap_i.wdata != wdata_q));
  assign fault_o = pending_q && changed;
  assign pending_d = tap_i.req && !tap_i.gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // The fields matter only while pending, so they load only then.
  always_ff @(posedge clk_i) begin
    if (pending_d) begin
      we_q    <= tap_i.we;
      addr_q  <= tap_i.addr;
      wdata_q <= tap_i.wdata;
      id_q    <= tap_i.id;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Pending means the previous cycle held an ungranted request.
  a_pending_follows_wait :
  assert property ((tap_i.req && !tap_i.gnt) |=> pending_q);
  a_pending_needs_wait :
  assert property (!(tap_i.req && !tap_i.gnt) |=> !pending_q);

  // Without a pending request nothing is flagged; a dropped request always is.
  a_no_fault_when_idle :
  assert property (!pending_q |-> !fault_o);
  a_dropped_request_faults :
  assert property ((pending_q && !tap_i.req) |-> fault_o);

  // The fault after a pending cycle is exactly the rule on the request fields of the two
  // cycles, checked against a plain copy of the previous cycle instead of the loaded fields.
  logic                 prev_we_q;
  logic [SP_ADDR_W-1:0] prev_addr_q;
  logic [SP_DATA_W-1:0] prev_wdata_q;
  logic [  SP_ID_W-1:0] prev_id_q;
  logic                 rule_broken;
  always_ff @(posedge clk_i) begin
    prev_we_q    <= tap_i.we;
    prev_addr_q  <= tap_i.addr;
    prev_wdata_q <= tap_i.wdata;
    prev_id_q    <= tap_i.id;
  end
  assign rule_broken = !tap_i.req
                    || (tap_i.we != prev_we_q)
                    || (tap_i.addr != prev_addr_q)
                    || (tap_i.id != prev_id_q)
                    || (prev_we_q && (tap_i.wdata != prev_wdata_q));
  a_fault_exact :
  assert property ((tap_i.req && !tap_i.gnt) |=> fault_o == rule_broken);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
