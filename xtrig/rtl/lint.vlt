`verilator_config
// Lint waivers of the cross-trigger matrix, each with its reason.

// The packages name every register field, code and limit of the specification for software
// and the reference model; the RTL uses the ones it decodes.
lint_off -rule UNUSEDPARAM -file "*/xtrig_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/xtrig_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_reg_pkg.sv"
