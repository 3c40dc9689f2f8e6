cmn_sync.sv
cmn_hs_cross.sv
xtrig_hs_props.sv
xtrig_hs_ftop.sv
