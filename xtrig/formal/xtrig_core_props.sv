// xtrig_core_props: the map stage's channels, output requests and event flag against the
// specification's equations over the one configuration it is given. Bound into xtrig_core (a
// stage with no clock): immediate assertions in the proof (FORMAL), deferred immediate ones in
// simulation.

// Some ports serve one of the two forms only.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module xtrig_core_props
  import xtrig_pkg::*;
#(
    parameter  int unsigned PORTS    = XT_PORTS,
    parameter  int unsigned CHANNELS = XT_CHANNELS,
    parameter  int unsigned EXT_IN   = XT_EXT_IN,
    parameter  int unsigned EXT_OUT  = XT_EXT_OUT,
    localparam int unsigned ExtInW   = (EXT_IN > 0) ? EXT_IN : 1,
    localparam int unsigned ExtOutW  = (EXT_OUT > 0) ? EXT_OUT : 1
) (
    input logic       [        PORTS-1:0] trig_ev_i,
    input logic       [        PORTS-1:0] fault_ev_i,
    input logic       [       ExtInW-1:0] ext_ev_i,
    input logic       [     CHANNELS-1:0] sw_i,
    input xtrig_cfg_t                     cfg_i,
    input logic       [     CHANNELS-1:0] chan_o,
    input logic       [PORTS+ExtOutW-1:0] req_o,
    input logic                           any_o
);

  // raw[c] = OR over k of (trig_ev[k] & IN_TRIG[k][c]) | (fault_ev[k] & IN_FAULT[k][c])
  //        | OR over e of (ext_ev[e] & EXT_MAP[e][c]) | sw[c];  chan = raw & ~GATE;
  // req[o] = OR over c of (chan[c] & OUT_MAP[o][c]).
  logic [     CHANNELS-1:0] ref_chan;
  logic [PORTS+ExtOutW-1:0] ref_req;
  logic                     ref_any;

  always_comb begin
    ref_req = '0;
    ref_any = (sw_i != '0);
    for (int chan = 0; chan < CHANNELS; chan++) begin
      ref_chan[chan] = sw_i[chan];
      for (int port = 0; port < PORTS; port++) begin
        if (trig_ev_i[port] && cfg_i.in_trig[port][chan]) ref_chan[chan] = 1'b1;
        if (fault_ev_i[port] && cfg_i.in_fault[port][chan]) ref_chan[chan] = 1'b1;
      end
      for (int ext = 0; ext < int'(EXT_IN); ext++) begin
        if (ext_ev_i[ext] && cfg_i.ext_map[ext][chan]) ref_chan[chan] = 1'b1;
      end
      if (cfg_i.gate[chan]) ref_chan[chan] = 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      ref_any = ref_any || trig_ev_i[port] || fault_ev_i[port];
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (ref_chan[chan] && cfg_i.out_map[port][chan]) ref_req[port] = 1'b1;
      end
    end
    for (int ext = 0; ext < int'(EXT_IN); ext++) begin
      ref_any = ref_any || ext_ev_i[ext];
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        if (ref_chan[chan] && cfg_i.out_map[XT_EXT_OUT_BASE+ext][chan]) ref_req[PORTS+ext] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    assert (chan_o == ref_chan);
    assert (req_o == ref_req);
    assert (any_o == ref_any);
  end
`else
  always_comb begin
    a_core_chan : assert final ($isunknown({trig_ev_i, fault_ev_i, sw_i}) || chan_o == ref_chan);
    a_core_req : assert final ($isunknown({trig_ev_i, fault_ev_i, sw_i}) || req_o == ref_req);
    a_core_any : assert final ($isunknown({trig_ev_i, fault_ev_i, sw_i}) || any_o == ref_any);
  end
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
