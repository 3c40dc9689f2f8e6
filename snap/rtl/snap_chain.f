# snap_chain synthesis file list. Paths relative to this folder; the common pieces first, then
# the block's packages and units, the top last.
../../common/rtl/cmn_pkg.sv
../../common/rtl/cmn_reg_pkg.sv
../../common/rtl/cmn_timebase.sv
../../common/rtl/cmn_lowest_onehot.sv
../../common/rtl/cmn_reg_front.sv
../../common/rtl/cmn_reg_decode.sv
../../common/rtl/cmn_time_regs.sv
../../common/rtl/cmn_status_bank.sv
../../common/rtl/cmn_cfg_shadow.sv
../../common/rtl/cmn_hist_ram.sv
snap_pkg.sv
snap_reg_pkg.sv
snap_seg.sv
snap_cfg.sv
snap_seq.sv
snap_deser.sv
snap_mem.sv
snap_status.sv
snap_slave.sv
snap_ctrl.sv
snap_chain.sv
