`verilator_config
// Lint waivers of the AXI4 protocol checker bank, each with its reason.

// The packages name every register field, fault code and encoding of the specification for
// software and the reference model; the RTL uses the ones it decodes.
lint_off -rule UNUSEDPARAM -file "*/axi4_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/axi4_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_reg_pkg.sv"
