// sp_gnt_lat_props: sp_chk_gnt_lat against the plain wait count of the specification: one
// fault per wait, exactly in the cycle in which the wait reaches the limit. Bound into the
// unit; the count and flag invariants make the proof inductive.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_gnt_lat_props #(
    parameter int unsigned MAX_GNT_LAT = 64
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               req_i,
    input logic                               gnt_i,
    input logic [                       15:0] limit_i,
    input logic                               fault_o,
    // state of the unit
    input logic [$clog2(MAX_GNT_LAT + 2)-1:0] wait_if_q,
    input logic                               faulted_q
);

  localparam int unsigned WaitW = $clog2(MAX_GNT_LAT + 2);
  localparam int unsigned Cap = MAX_GNT_LAT + 1;  // the count stops above every legal limit

  // Reference: W counts the consecutive cycles with req high and gnt low, this one included.
  logic             waiting;
  logic [WaitW-1:0] ref_wait_q;  // W of the previous cycle
  logic [WaitW-1:0] ref_wait;  // W of this cycle
  logic             ref_faulted_q;  // this wait has faulted in an earlier cycle
  logic             ref_fault;

  assign waiting   = req_i && !gnt_i;
  assign ref_wait  = !waiting ? '0 : (32'(ref_wait_q) >= Cap) ? WaitW'(Cap) : ref_wait_q + 1'b1;
  assign ref_fault = waiting && !ref_faulted_q && (32'(ref_wait) == 32'(limit_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_wait_q    <= '0;
      ref_faulted_q <= 1'b0;
    end else begin
      ref_wait_q    <= ref_wait;
      ref_faulted_q <= waiting && (ref_faulted_q || ref_fault);
    end
  end

  logic p_fault_exact;  // the fault is raised exactly when the wait reaches the limit, once
  logic p_once;  // no second fault in a wait
  logic p_count_state;  // the unit's registered count is the reference count plus one
  logic p_flag_state;

  assign p_fault_exact = fault_o == ref_fault;
  assign p_once = !(fault_o && ref_faulted_q);
  assign p_count_state = 32'(wait_if_q) == ((32'(ref_wait_q) >= Cap) ? Cap : 32'(ref_wait_q) + 1);
  assign p_flag_state = faulted_q == ref_faulted_q;

`ifdef FORMAL
  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (p_fault_exact);
      assert (p_once);
      assert (p_count_state);
      assert (p_flag_state);
    end
  end
  // Reachability, for the cover run: a fault after a wait of three, and a faulted wait going on.
  always_comb begin
    if (rst_ni) begin
      cover (fault_o && (ref_wait >= WaitW'(3)));
      cover (ref_faulted_q && waiting && !fault_o);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Random initial state may meet the first edge before the bench drives the reset: the
  // properties are checked from the second edge of each attempt on.
  a_gnt_fault_exact :
  assert property (##1 p_fault_exact);
  a_gnt_once :
  assert property (##1 p_once);
  a_gnt_count_state :
  assert property (##1 p_count_state);
  a_gnt_flag_state :
  assert property (##1 p_flag_state);
  // A fault needs a request waiting; after it, the wait stays quiet until it ends.
  a_gnt_fault_waits :
  assert property (fault_o |-> req_i && !gnt_i);
  a_gnt_no_fault_after_fault :
  assert property (fault_o |=> !fault_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
