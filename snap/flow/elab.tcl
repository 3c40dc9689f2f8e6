# Elaboration check of the state snapshot chain: no latch, combinational loop, undriven or
# multiply driven net. The top is set by the caller (SNAP_ELAB_TOP); the RAM macros are read
# as black boxes, as in the layout flow.
yosys hierarchy -check -top $::env(SNAP_ELAB_TOP)
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
