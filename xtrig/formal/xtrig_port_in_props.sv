// xtrig_port_in_props: an asynchronous port's front end delivers into clk_i exactly the
// crossing's payload (the merge's kinds and count, xtrig_merge_props), zero outside its valid
// cycle, a count only with a kind. Bound into xtrig_port_in; immediate assertions for the
// proof (FORMAL), concurrent ones in simulation. The crossing's own properties are bound into
// it (xtrig_hs_props).

// Some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module xtrig_port_in_props
  import xtrig_pkg::*;
#(
    parameter bit ASYNC = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  XT_KINDS-1:0] evt_o,
    input logic [XT_MERGE_W-1:0] merged_o
);

  bit rst_seen = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
    else rst_seen <= rst_seen;
  end

  if (ASYNC) begin : gen_async
    logic                  dst_valid;
    logic [  XT_KINDS-1:0] fly_kinds;
    logic [XT_MERGE_W-1:0] fly_count;

    assign dst_valid = xtrig_port_in.gen_async.dst_valid;
    assign {fly_count, fly_kinds} = xtrig_port_in.gen_async.u_cross.data_q;

    logic p_delivers_payload;  // the map stage sees the transfer's payload in its valid cycle
    logic p_quiet_otherwise;  // and nothing in any other cycle
    logic p_merged_needs_kind;  // a merged count travels only with a delivered kind

    assign p_delivers_payload  = !dst_valid || ({merged_o, evt_o} == {fly_count, fly_kinds});
    assign p_quiet_otherwise   = dst_valid || ({merged_o, evt_o} == '0);
    assign p_merged_needs_kind = (merged_o == '0) || (evt_o != '0);

`ifdef FORMAL
    always_comb begin
      if (rst_ni && rst_seen) begin
        assert (p_delivers_payload);
        assert (p_quiet_otherwise);
        assert (p_merged_needs_kind);
      end
    end
`else
    // verilator lint_off SYNCASYNCNET
    a_in_delivers_payload :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) p_delivers_payload);
    a_in_quiet_otherwise :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) p_quiet_otherwise);
    a_in_merged_needs_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) p_merged_needs_kind);
    // verilator lint_on SYNCASYNCNET
`endif
  end

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
