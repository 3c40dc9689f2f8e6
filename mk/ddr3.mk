# ddr3_timing_checker: lint, test and elab.
