`verilator_config
// Lint waivers of the state snapshot chain, each with its reason.

// The packages name every register field, fault code and limit of the specification for
// software and the reference model; the RTL uses the ones it decodes.
lint_off -rule UNUSEDPARAM -file "*/snap_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/snap_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_reg_pkg.sv"
