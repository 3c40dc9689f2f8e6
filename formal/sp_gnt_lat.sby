# Grant-latency checker against the plain wait count: the default limit range, the minimum
# and the widest one.

[tasks]
max64
max1
max65535

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
max64: read_slang -D FORMAL -f formal.f --top sp_chk_gnt_lat -G MAX_GNT_LAT=64
max1: read_slang -D FORMAL -f formal.f --top sp_chk_gnt_lat -G MAX_GNT_LAT=1
max65535: read_slang -D FORMAL -f formal.f --top sp_chk_gnt_lat -G MAX_GNT_LAT=65535
prep -top sp_chk_gnt_lat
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
