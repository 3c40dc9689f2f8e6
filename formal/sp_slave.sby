# Slave port protocol: responses against the reference read pipeline, the grant at reset,
# and the readout contract the trace buffer proof assumes.

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f formal.f --top sp_slave
prep -top sp_slave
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
