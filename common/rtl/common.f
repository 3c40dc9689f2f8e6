# Pieces shared by the instruments of the project. Paths relative to this folder.
cmn_timebase.sv
cmn_lowest_onehot.sv
cmn_pkg.sv
cmn_reg_pkg.sv
cmn_reg_front.sv
cmn_reg_decode.sv
cmn_time_regs.sv
cmn_status_bank.sv
cmn_cfg_shadow.sv
cmn_hist_ram.sv
cmn_hist_ring.sv
cmn_sync.sv
cmn_hs_cross.sv
