# axi4_checker synthesis file list. Paths relative to this folder; the common pieces first,
# then the block's packages and units, the top last.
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
axi4_pkg.sv
axi4_reg_pkg.sv
axi4_tap.sv
axi4_hs_chk.sv
axi4_addr_chk.sv
axi4_strb_sum.sv
axi4_wr_track.sv
axi4_rd_track.sv
axi4_sync.sv
axi4_status.sv
axi4_hist.sv
axi4_cfg.sv
axi4_slave.sv
axi4_checker.sv
