# Elaboration check of the trace compressor: no latch, combinational loop, undriven or
# multiply driven net. The RAM macros are read as black boxes, as in the layout flow.
yosys hierarchy -check -top tcomp_elab_wrap
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
