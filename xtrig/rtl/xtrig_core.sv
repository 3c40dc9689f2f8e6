// xtrig_core: the map stage of the cross-trigger matrix, one clk_i cycle: every delivered
// event through the input map and the channel gate to the channels, and the channels through
// the output map to the output requests, all under the one active configuration.

module xtrig_core
  import xtrig_pkg::*;
#(
    parameter  int unsigned PORTS    = XT_PORTS,
    parameter  int unsigned CHANNELS = XT_CHANNELS,
    parameter  int unsigned EXT_IN   = XT_EXT_IN,
    parameter  int unsigned EXT_OUT  = XT_EXT_OUT,
    localparam int unsigned ExtInW   = (EXT_IN > 0) ? EXT_IN : 1,
    localparam int unsigned ExtOutW  = (EXT_OUT > 0) ? EXT_OUT : 1
) (
    input  logic       [        PORTS-1:0] trig_ev_i,
    input  logic       [        PORTS-1:0] fault_ev_i,
    input  logic       [       ExtInW-1:0] ext_ev_i,
    input  logic       [     CHANNELS-1:0] sw_i,
    // The map stage reads the maps and the gate; the other fields serve other units.
    // verilator lint_off UNUSEDSIGNAL
    input  xtrig_cfg_t                     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [     CHANNELS-1:0] chan_o,
    output logic       [PORTS+ExtOutW-1:0] req_o,
    output logic                           any_o
);

  logic [CHANNELS-1:0] raw;
  logic [  ExtInW-1:0] ext_ev;

  // At EXT_IN 0 the one input bit exists and is ignored.
  assign ext_ev = (EXT_IN > 0) ? ext_ev_i : '0;

  // Each channel is one wide OR of event-and-map terms: a few gate levels.
  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      raw[chan] = sw_i[chan];
      for (int port = 0; port < PORTS; port++) begin
        raw[chan] = raw[chan] | (trig_ev_i[port] & cfg_i.in_trig[port][chan]) |
            (fault_ev_i[port] & cfg_i.in_fault[port][chan]);
      end
      for (int ext = 0; ext < int'(EXT_IN); ext++) begin
        raw[chan] = raw[chan] | (ext_ev[ext] & cfg_i.ext_map[ext][chan]);
      end
    end
  end

  assign chan_o = raw & ~cfg_i.gate[CHANNELS-1:0];

  always_comb begin
    req_o = '0;
    for (int port = 0; port < PORTS; port++) begin
      req_o[port] = |(chan_o & cfg_i.out_map[port][CHANNELS-1:0]);
    end
    for (int ext = 0; ext < int'(EXT_OUT); ext++) begin
      req_o[PORTS+ext] = |(chan_o & cfg_i.out_map[XT_EXT_OUT_BASE+ext][CHANNELS-1:0]);
    end
  end

  // Every event is logged, routed or not.
  assign any_o = (trig_ev_i != '0) || (fault_ev_i != '0) || (ext_ev != '0) || (sw_i != '0);

`ifndef SYNTHESIS
  // Deferred checks: the stage has no clock. A channel fires only from an event, and a
  // request only from a channel.
  always_comb begin
    a_chan_needs_event : assert final (chan_o == '0 || any_o);
    a_req_needs_chan : assert final (req_o == '0 || chan_o != '0);
  end
`endif

endmodule
