# Property modules bound into the RTL in every Verilator bench (the same properties that
# formal/*.sby proves). Paths relative to this folder.
sp_cfg_props.sv
sp_seq_props.sv
sp_order_props.sv
sp_gnt_lat_props.sv
sp_trace_buf_props.sv
sp_slave_props.sv
sp_binds.sv
