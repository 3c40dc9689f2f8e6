// sp_slave_props: the slave port's protocol against a reference pipeline of accepted reads:
// one response per read, in request order, at the fixed latency, none without a request; the
// grant low in reset and in the first cycle after it; no trace read while capture runs.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_slave_props
  import survey_probe_pkg::*;
#(
    parameter int unsigned ID_W = SP_ID_W
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    // the request and response fields the protocol is about (the port types are parameters)
    input logic                       slv_req_req_i,
    input logic                       slv_req_we_i,
    input logic        [    ID_W-1:0] slv_req_id_i,
    input logic                       slv_gnt_o,
    input logic                       slv_rsp_rvalid_o,
    input logic        [    ID_W-1:0] slv_rsp_id_o,
    input buf_status_t                buf_i,
    input logic                       rd_req_o,
    input logic        [SP_POS_W-1:0] rd_index_o
);

  localparam int unsigned ReadLatency = 4;  // response in the fourth cycle after the handshake

  // Reference: the accepted reads of the last ReadLatency cycles, newest first. A reset drops
  // the reads in flight, as it clears this pipeline.
  logic                             read_accept;
  logic [ReadLatency-1:0]           ref_valid_q;
  logic [ReadLatency-1:0][ID_W-1:0] ref_id_q;
  logic                             ref_grant_q;  // a clock edge has passed since reset

  assign read_accept = slv_req_req_i && slv_gnt_o && !slv_req_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
      ref_grant_q <= 1'b0;
    end else begin
      ref_valid_q <= {ref_valid_q[ReadLatency-2:0], read_accept};
      ref_grant_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_id_q <= {ref_id_q[ReadLatency-2:0], slv_req_id_i};
  end

  logic p_rsp_valid;  // a response exactly ReadLatency cycles after each accepted read
  logic p_rsp_id;  // with that read's id
  logic p_grant;  // grant low in reset and in the first cycle after it, high from then on
  logic p_rsp_quiet;  // no response in reset
  logic p_no_trace_read_running;  // no trace read while capture runs (PRE or POST)
  logic p_trace_read_in_range;

  assign p_rsp_valid = slv_rsp_rvalid_o == ref_valid_q[ReadLatency-1];
  assign p_rsp_id = !slv_rsp_rvalid_o || (slv_rsp_id_o == ref_id_q[ReadLatency-1]);
  assign p_grant = slv_gnt_o == (rst_ni && ref_grant_q);
  assign p_rsp_quiet = rst_ni || !slv_rsp_rvalid_o;
  assign p_no_trace_read_running = !rd_req_o
      || !((buf_i.state == CAP_PRE) || (buf_i.state == CAP_POST));
  assign p_trace_read_in_range = !rd_req_o || (rd_index_o < buf_i.valid_count);

`ifdef FORMAL
  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    assert (p_grant);
    assert (p_rsp_quiet);
    if (rst_ni) begin
      assert (p_rsp_valid);
      assert (p_rsp_id);
      assert (p_no_trace_read_running);
      assert (p_trace_read_in_range);
    end
  end
  // Reachability, for the cover run: a response, and a trace read sent to the buffer.
  always_comb begin
    if (rst_ni) begin
      cover (slv_rsp_rvalid_o);
      cover (rd_req_o);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking

  // Random initial state may meet the first edge before the bench drives the reset: the
  // reference is compared from the second edge of each attempt on.
  a_slv_rsp_latency :
  assert property (disable iff (!rst_ni) read_accept |-> ##ReadLatency
                   slv_rsp_rvalid_o && slv_rsp_id_o == $past(
      slv_req_id_i, ReadLatency
  ));
  a_slv_rsp_needs_read :
  assert property (disable iff (!rst_ni) slv_rsp_rvalid_o |-> $past(read_accept, ReadLatency));
  a_slv_rsp_ref :
  assert property (disable iff (!rst_ni) ##1 p_rsp_valid && p_rsp_id);
  // The grant flop is reset by the first edge in reset at the latest.
  a_slv_gnt_low_in_reset :
  assert property (!rst_ni ##1 !rst_ni |-> !slv_gnt_o);
  a_slv_gnt_low_after_reset :
  assert property (!rst_ni ##1 rst_ni |-> !slv_gnt_o);
  a_slv_gnt_high :
  assert property (disable iff (!rst_ni) ##1 p_grant);
  a_slv_no_trace_read_running :
  assert property (disable iff (!rst_ni) p_no_trace_read_running);
  a_slv_trace_read_in_range :
  assert property (disable iff (!rst_ni) p_trace_read_in_range);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
