# ddr3_timing_checker synthesis file list. Paths relative to this folder; the common pieces
# first, then the block's packages and units, the top last.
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
../../common/rtl/cmn_hist_ring.sv
ddr3_pkg.sv
ddr3_reg_pkg.sv
ddr3_tap.sv
ddr3_decode.sv
ddr3_mode.sv
ddr3_bank_state.sv
ddr3_rank_state.sv
ddr3_rules.sv
ddr3_status.sv
ddr3_hist.sv
ddr3_cfg.sv
ddr3_slave.sv
ddr3_timing_checker.sv
