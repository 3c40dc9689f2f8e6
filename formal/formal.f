survey_probe_pkg.sv
sp_chk_gnt_lat.sv
sp_chk_order.sv
sp_trig_cmp.sv
sp_trig_seq.sv
sp_cfg_shadow.sv
sp_trace_ram.sv
sp_trace_buf.sv
sp_slave.sv
sp_fakeram_stub.sv
sp_cfg_props.sv
sp_seq_props.sv
sp_order_props.sv
sp_gnt_lat_props.sv
sp_trace_buf_props.sv
sp_slave_props.sv
sp_binds.sv
sp_cfg_seq_ftop.sv
