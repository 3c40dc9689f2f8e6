# Property modules bound into the crossing and the matrix units in every Verilator bench that
# lists this file after the matrix's file list (the properties that the xtrig proofs prove).
# Paths relative to this folder.
xtrig_hs_props.sv
xtrig_merge_props.sv
xtrig_port_in_props.sv
xtrig_cfg_props.sv
xtrig_core_props.sv
xtrig_out_props.sv
xtrig_binds.sv
