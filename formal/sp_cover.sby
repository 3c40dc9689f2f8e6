# Reachability of the cases the proofs are about: every cover statement of the property
# modules must be reached (bounded, as covers are), so no proof holds vacuously.

[tasks]
cfg_seq
order
gnt_lat
trace_buf
slave

[options]
mode cover
cfg_seq: depth 12
order: depth 12
gnt_lat: depth 8
trace_buf: depth 40
slave: depth 10

[engines]
smtbmc bitwuzla

[script]
cfg_seq: read_slang -D FORMAL -f formal.f --top sp_cfg_seq_ftop
order: read_slang -D FORMAL -f formal.f --top sp_chk_order -G OUTSTANDING=4 -G WR_TRACK=4
gnt_lat: read_slang -D FORMAL -f formal.f --top sp_chk_gnt_lat -G MAX_GNT_LAT=64
trace_buf: read_slang -D FORMAL -f formal.f --top sp_trace_buf -G TRACE_DEPTH=16 -G AUTO_ARM=0
slave: read_slang -D FORMAL -f formal.f --top sp_slave
cfg_seq: prep -top sp_cfg_seq_ftop
order: prep -top sp_chk_order
gnt_lat: prep -top sp_chk_gnt_lat
trace_buf: prep -top sp_trace_buf
slave: prep -top sp_slave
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
