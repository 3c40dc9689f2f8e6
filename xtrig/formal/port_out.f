xtrig_pkg.sv
cmn_sync.sv
cmn_hs_cross.sv
xtrig_port_rst.sv
xtrig_out.sv
xtrig_hs_props.sv
xtrig_out_props.sv
xtrig_port_out_ftop.sv
