# make mutants: the 30 deliberate one-line RTL faults of mutants/mutants.tsv, each applied to its
# own copy of the RTL and run against the one test its row names, with the RTL's assertions
# compiled out (-DSYNTHESIS), nproc at a time. Fails if a fault listed as caught survives, on a
# build error, a time-out, a row it cannot apply, or a named test that fails on the unchanged RTL.

MUTANTS_TARGETS += mutants-survey_probe

SP_MUT_JOBS ?= $(shell nproc)

.PHONY: mutants-survey_probe

mutants-survey_probe: tools-test
	$(PYTHON) mutants/run_mutants.py run --out $(BUILD)/mutants --jobs $(SP_MUT_JOBS)
