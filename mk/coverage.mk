# make coverage: every survey_probe bench again, built with Verilator line and user coverage in
# its own build root (make test's builds stay as they are), one pytest per bench folder in
# parallel; then tests/coverage/report.py merges the runs with verilator_coverage, prints line
# and branch-arm figures for the block and per RTL file, and checks the plan's cover points.
# Fails on a failed test, below 90%, on an unhit cover bin and on any missing report.

COVERAGE_TARGETS += coverage-survey_probe

SP_COV_ROOT    := $(BUILD)/coverage
SP_COV_BENCHES := $(filter-out tests/system,$(patsubst %/,%,$(sort $(dir $(wildcard tests/*/test_*.py)))))
SP_COV_JOBS    ?= $(shell nproc)
SP_BUILD_JOBS  ?= 2

.PHONY: coverage-survey_probe tools-coverage

tools-coverage:
	@command -v verilator_coverage >/dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
	@$(PYTHON) -c "import yaml" || { echo "missing: PyYAML (cocotb-coverage needs it)"; exit 1; }

coverage-survey_probe: tools-test tools-coverage
	@rm -rf $(SP_COV_ROOT) && mkdir -p $(SP_COV_ROOT)
	@echo "coverage runs: $(SP_COV_BENCHES)"
	@printf '%s\n' $(SP_COV_BENCHES) | SP_COVERAGE=1 SP_BUILD_ROOT=$(abspath $(SP_COV_ROOT)) \
	  SP_BUILD_JOBS=$(SP_BUILD_JOBS) xargs -P $(SP_COV_JOBS) -I{} sh -c \
	  'log=$(SP_COV_ROOT)/$$(basename {}).log; \
	   if $(PYTHON) -m pytest -q -p no:cacheprovider {} > $$log 2>&1; then \
	     echo "passed: {} ($$(tail -n 1 $$log))"; \
	   else tail -n 30 $$log; echo "FAILED: {} (log: $$log)"; exit 1; fi'
	$(PYTHON) tests/coverage/report.py $(SP_COV_ROOT)
