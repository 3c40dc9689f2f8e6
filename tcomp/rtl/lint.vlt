`verilator_config
// Lint waivers of the lossless trace compressor, each with its reason.

// The packages name every register field, token constant and code of the specification for
// software and the reference model; the RTL uses the ones it decodes.
lint_off -rule UNUSEDPARAM -file "*/tcomp_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tcomp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cmn_reg_pkg.sv"
