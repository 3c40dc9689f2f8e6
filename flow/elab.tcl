# Elaboration check of the whole design: no latch, combinational loop, undriven or multiply
# driven net. The RAM macro is read as a black box (its model is not read), as in the
# layout flow.
yosys hierarchy -check -top survey_probe
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
