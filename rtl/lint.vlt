`verilator_config
// Lint waivers for the whole design, each with its reason.
