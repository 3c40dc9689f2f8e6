# Elaboration check of the cross-trigger matrix: no latch, combinational loop, undriven or
# multiply driven net. The log is flops; there is no macro.
yosys hierarchy -check -top xtrig_matrix
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
