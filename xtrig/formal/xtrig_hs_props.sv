// xtrig_hs_props: delivery properties of cmn_hs_cross against a reference kept here from the
// launches and the valid cycles alone. Bound into the crossing; immediate assertions for the
// proof (FORMAL), the same properties as concurrent assertions in simulation.

// The reference flops and some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module xtrig_hs_props #(
    parameter int unsigned DATA_W = 1
) (
    input logic              src_clk_i,
    input logic              src_rst_ni,
    input logic              src_clr_i,
    input logic              launch,
    input logic [DATA_W-1:0] src_data_i,
    input logic              dst_clk_i,
    input logic              dst_rst_ni,
    input logic              dst_clr_i,
    input logic              dst_valid_o,
    input logic [DATA_W-1:0] dst_data_o
);

  // Each side counts only after its first reset: the state before it is arbitrary.
  bit src_rst_seen = 1'b0;
  bit dst_rst_seen = 1'b0;
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) src_rst_seen <= 1'b1;
    else src_rst_seen <= src_rst_seen;
  end
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) dst_rst_seen <= 1'b1;
    else dst_rst_seen <= dst_rst_seen;
  end

  // Each side has run a clock edge out of its reset.
  bit src_up = 1'b0;
  bit dst_up = 1'b0;
  always_ff @(posedge src_clk_i) begin
    if (src_rst_ni && src_rst_seen) src_up <= 1'b1;
  end
  always_ff @(posedge dst_clk_i) begin
    if (dst_rst_ni && dst_rst_seen && !dst_clr_i) dst_up <= 1'b1;
  end

  // A reset or clear of a side once it has run: transfers in flight may then be
  // discarded, so the exact accounting holds only before it (clean).
  logic disturb;
  bit   dirty = 1'b0;
  assign disturb = (src_up && (!src_rst_ni || src_clr_i)) || (dst_up && (!dst_rst_ni || dst_clr_i));
  always_ff @(posedge disturb) begin
    dirty <= 1'b1;
  end

  // Reference: launches (source clock) and deliveries (destination clock), modulo 4; the
  // payload of the last launch; destination edges since the launch of the transfer in flight.
  bit   [       1:0] launches = 2'd0;
  bit   [       1:0] deliveries = 2'd0;
  bit   [DATA_W-1:0] ref_data = '0;
  bit                ever_launched = 1'b0;
  bit   [       1:0] dst_wait = 2'd0;
  logic [       1:0] in_flight;

  assign in_flight = launches - deliveries;

  always_ff @(posedge src_clk_i) begin
    if (src_rst_seen && src_rst_ni && launch) begin
      launches      <= launches + 2'd1;
      ref_data      <= src_data_i;
      ever_launched <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_rst_seen && dst_rst_ni && dst_valid_o) begin
      deliveries <= deliveries + 2'd1;
    end
    if (in_flight == 2'd0) begin
      dst_wait <= 2'd0;
    end else if (dst_wait != 2'd3) begin
      dst_wait <= dst_wait + 2'd1;
    end
  end

  // Launches are marked with the destination's reset-or-clear epoch, which steps when a reset
  // or clear of that side begins: a valid cycle must deliver a launch of the current epoch (a
  // request raised before the destination's reset or clear is never taken after it; one
  // raised during the clear may be).
  logic dst_gone;
  bit   gone_epoch = 1'b0;
  bit   launch_epoch = 1'b0;
  bit   launched_once = 1'b0;
  assign dst_gone = !dst_rst_ni || dst_clr_i;
  always_ff @(posedge dst_gone) begin
    gone_epoch <= !gone_epoch;
  end
  always_ff @(posedge src_clk_i) begin
    if (src_rst_seen && src_rst_ni && launch) begin
      launch_epoch  <= gone_epoch;
      launched_once <= 1'b1;
    end
  end

  logic clean;
  logic p_one_in_flight;  // at most one transfer between launch and delivery
  logic p_launch_after_delivery;  // a launch only once the previous transfer is delivered
  logic p_valid_has_launch;  // every valid cycle delivers a launched, undelivered transfer
  logic p_payload;  // the payload read is the payload launched
  logic p_fresh;  // a valid cycle delivers a launch made after the destination's last reset
  logic p_data_idle;  // no payload bits reach the destination outside the valid cycle
  logic p_latency;  // a transfer's valid cycle begins at the 2nd destination edge after launch
  logic p_on_time;  // and no transfer waits longer

  assign clean = src_up && dst_up && !dirty;
  assign p_one_in_flight = in_flight <= 2'd1;
  assign p_launch_after_delivery = !launch || (in_flight == 2'd0);
  assign p_valid_has_launch = !dst_valid_o || (in_flight == 2'd1);
  assign p_payload = !dst_valid_o || (ever_launched && (dst_data_o == ref_data));
  assign p_data_idle = dst_valid_o || (dst_data_o == '0);
  assign p_fresh = !dst_valid_o || (launched_once && (launch_epoch == gone_epoch));
  assign p_latency = dst_valid_o == ((in_flight == 2'd1) && (dst_wait == 2'd2));
  assign p_on_time = (in_flight == 2'd0) || (dst_wait <= 2'd2);

`ifdef FORMAL
  always_comb begin
    if (clean) begin
      assert (p_one_in_flight);
      assert (p_launch_after_delivery);
      assert (p_valid_has_launch);
      assert (p_latency);
      assert (p_on_time);
    end
    if (dst_up && dst_rst_ni) begin
      assert (p_payload);
      assert (p_data_idle);
      assert (p_fresh);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_hs_one_in_flight :
  assert property (@(posedge dst_clk_i) !clean || p_one_in_flight);
  a_hs_launch_after_delivery :
  assert property (@(posedge src_clk_i) !clean || p_launch_after_delivery);
  a_hs_valid_has_launch :
  assert property (@(posedge dst_clk_i) !clean || p_valid_has_launch);
  a_hs_latency :
  assert property (@(posedge dst_clk_i) !clean || p_latency);
  a_hs_on_time :
  assert property (@(posedge dst_clk_i) !clean || p_on_time);
  a_hs_payload :
  assert property (@(posedge dst_clk_i) !(dst_up && dst_rst_ni) || p_payload);
  a_hs_fresh :
  assert property (@(posedge dst_clk_i) !(dst_up && dst_rst_ni) || p_fresh);
  a_hs_data_idle :
  assert property (@(posedge dst_clk_i) !(dst_up && dst_rst_ni) || p_data_idle);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
