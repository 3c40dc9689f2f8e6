# System bench: survey_probe, ddr3_timing_checker and axi4_checker, each on its own clock,
# linked through xtrig_matrix on a fourth (tests/system). One build, one simulation of every
# case; each case prints its figures as a "[make test] system bench" line.

TEST_TARGETS += test-system

.PHONY: test-system

test-system: tools-test
	$(PYTHON) -m pytest -q tests/system
