# trace_comp synthesis file list. Paths relative to this folder; the common pieces first,
# then the block's packages and units, the top last.
../../common/rtl/cmn_pkg.sv
../../common/rtl/cmn_reg_pkg.sv
../../common/rtl/cmn_timebase.sv
../../common/rtl/cmn_reg_front.sv
../../common/rtl/cmn_reg_decode.sv
../../common/rtl/cmn_time_regs.sv
../../common/rtl/cmn_status_bank.sv
../../common/rtl/cmn_cfg_shadow.sv
../../common/rtl/cmn_hist_ram.sv
tcomp_pkg.sv
tcomp_reg_pkg.sv
tcomp_compare.sv
tcomp_encode.sv
tcomp_capture.sv
tcomp_pack.sv
tcomp_ring.sv
tcomp_cfg.sv
tcomp_status.sv
tcomp_slave.sv
trace_comp.sv
