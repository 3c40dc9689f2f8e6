# One configuration per cycle (xtrig_cfg, xtrig_core, xtrig_out wired as in xtrig_matrix): the
# active copy is the reference's, changed wholly at the edge ending a valid COMMIT; the map
# stage's channels and requests and each output's one-shot, delay and arrival follow the
# specification over that one copy; a delay completes as launched. One clock; k-induction.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f map.f --top xtrig_map_ftop
prep -top xtrig_map_ftop
async2sync

[files]
../../common/rtl/cmn_pkg.sv
../../common/rtl/cmn_cfg_shadow.sv
../rtl/xtrig_pkg.sv
../rtl/xtrig_cfg.sv
../rtl/xtrig_core.sv
../../common/rtl/cmn_sync.sv
../../common/rtl/cmn_hs_cross.sv
../rtl/xtrig_out.sv
xtrig_cfg_props.sv
xtrig_core_props.sv
xtrig_out_props.sv
xtrig_map_ftop.sv
map.f
