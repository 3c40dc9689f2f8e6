xtrig_pkg.sv
cmn_sync.sv
cmn_hs_cross.sv
xtrig_evt_merge.sv
xtrig_port_rst.sv
xtrig_port_in.sv
xtrig_hs_props.sv
xtrig_port_in_props.sv
xtrig_port_in_ftop.sv
