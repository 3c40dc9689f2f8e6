# Property modules bound into trace_comp's units in the Verilator benches (the same
# properties that the formal harness proves). Paths relative to this folder.
tcomp_pack_ref.sv
tcomp_pack_props.sv
tcomp_pack_bind.sv
