cmn_pkg.sv
cmn_cfg_shadow.sv
xtrig_pkg.sv
xtrig_cfg.sv
xtrig_core.sv
cmn_sync.sv
cmn_hs_cross.sv
xtrig_out.sv
xtrig_cfg_props.sv
xtrig_core_props.sv
xtrig_out_props.sv
xtrig_map_ftop.sv
