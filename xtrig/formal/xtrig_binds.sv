// Binds the property modules into the crossing and the matrix units, for every Verilator bench
// that lists this file (bind.f). The proofs bind the same modules in their harnesses.

bind cmn_hs_cross xtrig_hs_props #(.DATA_W(DATA_W)) u_hs_props (.*);

bind xtrig_evt_merge xtrig_merge_props #(
    .KINDS  (KINDS),
    .COUNT_W(COUNT_W)
) u_merge_props (.*);

bind xtrig_port_in xtrig_port_in_props #(.ASYNC(ASYNC)) u_port_in_props (.*);

bind xtrig_cfg xtrig_cfg_props #(
    .PORTS    (PORTS),
    .CHANNELS (CHANNELS),
    .EXT_IN   (EXT_IN),
    .EXT_OUT  (EXT_OUT),
    .LOG_DEPTH(LOG_DEPTH)
) u_cfg_props (.*);

bind xtrig_core xtrig_core_props #(
    .PORTS   (PORTS),
    .CHANNELS(CHANNELS),
    .EXT_IN  (EXT_IN),
    .EXT_OUT (EXT_OUT)
) u_core_props (.*);

bind xtrig_out xtrig_out_props #(.ASYNC(ASYNC)) u_out_props (.*);
