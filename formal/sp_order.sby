# Ordering checker against the per-id reference: the defaults, a table smaller than the id
# space (overflow without reuse) and the minimum sizes.

[tasks]
o8_w8
o4_w8
o1_w1

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
o8_w8: read_slang -D FORMAL -f formal.f --top sp_chk_order -G OUTSTANDING=8 -G WR_TRACK=8
o4_w8: read_slang -D FORMAL -f formal.f --top sp_chk_order -G OUTSTANDING=4 -G WR_TRACK=8
o1_w1: read_slang -D FORMAL -f formal.f --top sp_chk_order -G OUTSTANDING=1 -G WR_TRACK=1
prep -top sp_chk_order
async2sync

[files]
../rtl/survey_probe_pkg.sv
../rtl/sp_chk_gnt_lat.sv
../rtl/sp_chk_order.sv
../rtl/sp_trig_cmp.sv
../rtl/sp_trig_seq.sv
../rtl/sp_cfg_shadow.sv
../rtl/sp_trace_ram.sv
../rtl/sp_trace_buf.sv
../rtl/sp_slave.sv
sp_fakeram_stub.sv
formal.f
sp_cfg_props.sv
sp_seq_props.sv
sp_order_props.sv
sp_gnt_lat_props.sv
sp_trace_buf_props.sv
sp_slave_props.sv
sp_binds.sv
sp_cfg_seq_ftop.sv
