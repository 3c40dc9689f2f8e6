xtrig_pkg.sv
xtrig_evt_merge.sv
xtrig_merge_props.sv
xtrig_merge_ftop.sv
