# Trace buffer bookkeeping and RAM port: the smallest depth (behavioural array, AUTO_ARM = 0),
# the default depth on the macro banks (AUTO_ARM = 1) and the largest legal depth.

[tasks]
d16
d1024
d32768

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
d16: read_slang -D FORMAL -f formal.f --top sp_trace_buf -G TRACE_DEPTH=16 -G AUTO_ARM=0
d1024: read_slang -D FORMAL -f formal.f --top sp_trace_buf -G TRACE_DEPTH=1024 -G AUTO_ARM=1
d32768: read_slang -D FORMAL -f formal.f --top sp_trace_buf -G TRACE_DEPTH=32768 -G AUTO_ARM=1
prep -top sp_trace_buf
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
