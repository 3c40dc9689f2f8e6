`verilator_config
// Lint waivers of the DDR3 command-timing checker, each with its reason.

// The packages name every register field, fault code and limit of the specification for
// software and the reference model; the RTL uses the ones it decodes.
lint_off -rule UNUSEDPARAM -file "*/ddr3_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ddr3_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_reg_pkg.sv"
