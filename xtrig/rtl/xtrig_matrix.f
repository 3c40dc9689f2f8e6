# xtrig_matrix synthesis file list. Paths relative to this folder; the common pieces first,
# then the block's packages and units, the top last.
../../common/rtl/cmn_pkg.sv
../../common/rtl/cmn_reg_pkg.sv
../../common/rtl/cmn_timebase.sv
../../common/rtl/cmn_sync.sv
../../common/rtl/cmn_hs_cross.sv
../../common/rtl/cmn_reg_front.sv
../../common/rtl/cmn_reg_decode.sv
../../common/rtl/cmn_time_regs.sv
../../common/rtl/cmn_status_bank.sv
../../common/rtl/cmn_cfg_shadow.sv
xtrig_pkg.sv
xtrig_reg_pkg.sv
xtrig_port_rst.sv
xtrig_evt_merge.sv
xtrig_port_in.sv
xtrig_ext_in.sv
xtrig_core.sv
xtrig_out.sv
xtrig_log.sv
xtrig_status.sv
xtrig_cfg.sv
xtrig_slave.sv
xtrig_matrix.sv
