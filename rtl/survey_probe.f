survey_probe_pkg.sv
../common/rtl/cmn_timebase.sv
sp_tap.sv
sp_chk_req_stable.sv
sp_chk_gnt_lat.sv
sp_chk_order.sv
sp_checker_bank.sv
sp_trig_cmp.sv
sp_trig_seq.sv
sp_cfg_shadow.sv
sp_trace_ram.sv
sp_trace_buf.sv
sp_slave.sv
survey_probe.sv
