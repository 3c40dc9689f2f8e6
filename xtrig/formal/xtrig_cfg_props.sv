// xtrig_cfg_props: one configuration per cycle: the active copy is the reference active copy
// kept here from the commands and the specification's validation rules, so it changes only at
// the edge ending a COMMIT of a valid staged copy, and then wholly. Bound into xtrig_cfg;
// immediate assertions for the proof (FORMAL), concurrent ones in simulation.

// The reference flops and some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module xtrig_cfg_props
  import xtrig_pkg::*;
#(
    parameter int unsigned PORTS     = XT_PORTS,
    parameter int unsigned CHANNELS  = XT_CHANNELS,
    parameter int unsigned EXT_IN    = XT_EXT_IN,
    parameter int unsigned EXT_OUT   = XT_EXT_OUT,
    parameter int unsigned LOG_DEPTH = XT_LOG_DEPTH
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       stg_we_i,
    input xtrig_cfg_t stg_cfg_i,
    input logic       commit_i,
    input xtrig_cfg_t staged_o,
    input xtrig_cfg_t active_o,
    input logic       landed_o,
    input logic       rejected_o
);

  // The validation rules of the specification's register chapter, field by field.
  function automatic logic chans_ok(xt_chans_t chans);
    return (32'(chans) >> CHANNELS) == 0;
  endfunction

  function automatic logic cfg_ok(xtrig_cfg_t cfg);
    logic ok;
    ok = chans_ok(cfg.gate) && (32'(cfg.log_freeze) < LOG_DEPTH);
    for (int port = 0; port < PORTS; port++) begin
      ok = ok && chans_ok(cfg.in_trig[port]) && chans_ok(cfg.in_fault[port]) &&
          chans_ok(cfg.out_map[port]) && (32'(cfg.out_delay[port]) <= 255);
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      ok = ok && chans_ok(cfg.ext_map[ext]);
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      ok = ok && chans_ok(cfg.out_map[XT_EXT_OUT_BASE+ext]) &&
          (32'(cfg.out_delay[XT_EXT_OUT_BASE+ext]) <= 255);
    end
    return ok;
  endfunction

  localparam xtrig_cfg_t CfgReset = xt_cfg_reset(LOG_DEPTH);

  // Reference copies: a staged write lands in the staged copy unless a COMMIT is in the same
  // cycle; a COMMIT of a valid staged copy makes it active at the end of its cycle.
  xtrig_cfg_t ref_staged;
  xtrig_cfg_t ref_active;
  logic       ref_land;

  assign ref_land = commit_i && cfg_ok(ref_staged);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_staged <= CfgReset;
      ref_active <= CfgReset;
    end else begin
      if (ref_land) ref_active <= ref_staged;
      if (stg_we_i && !commit_i) ref_staged <= stg_cfg_i;
    end
  end

  bit rst_seen = 1'b0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
    else rst_seen <= rst_seen;
  end

  logic p_active;  // the active copy is the reference's: one set per cycle, changed wholly
  logic p_staged;
  logic p_land;  // a landing exactly at a COMMIT of a valid copy
  logic p_reject;  // a rejection exactly at a COMMIT of an invalid one
  logic p_active_valid;

  assign p_active = active_o == ref_active;
  assign p_staged = staged_o == ref_staged;
  assign p_land = landed_o == ref_land;
  assign p_reject = rejected_o == (commit_i && !cfg_ok(ref_staged));
  assign p_active_valid = cfg_ok(active_o);

`ifdef FORMAL
  always_comb begin
    if (rst_ni && rst_seen) begin
      assert (p_active);
      assert (p_staged);
      assert (p_land);
      assert (p_reject);
      assert (p_active_valid);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);
  // Random initial state may meet the first edge before the reset: from the second edge on.
  a_cfg_active :
  assert property (##1 p_active);
  a_cfg_staged :
  assert property (##1 p_staged);
  a_cfg_land :
  assert property (##1 p_land);
  a_cfg_reject :
  assert property (##1 p_reject);
  a_cfg_active_valid :
  assert property (##1 p_active_valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
