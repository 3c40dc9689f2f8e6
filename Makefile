# survey-probe build. Every target covers every block of the repository; each block's part
# lives in mk/<block>.mk and the checks that span blocks in mk/<check>.mk. Each target fails
# if a tool it needs is missing.

PYTHON ?= python3
BUILD  := build

export TMPDIR ?= /tmp

LINT_TARGETS     :=
TEST_TARGETS     :=
ELAB_TARGETS     :=
COVERAGE_TARGETS :=
FORMAL_TARGETS   :=
MUTANTS_TARGETS  :=
PNR_TARGETS      :=
SYNTH_TARGETS    :=

include mk/survey_probe.mk
include mk/coverage.mk
include mk/formal.mk
include mk/mutants.mk
include mk/pnr.mk
include mk/synth.mk
include mk/ddr3.mk
include mk/axi4.mk
include mk/xtrig.mk
include mk/xtrig_formal.mk
include mk/tcomp.mk
include mk/tcomp_formal.mk
include mk/snap.mk
include mk/system.mk

.PHONY: all lint test elab coverage formal mutants pnr synth clean

all: lint test elab

lint: $(LINT_TARGETS)
test: $(TEST_TARGETS)
elab: $(ELAB_TARGETS)
coverage: $(COVERAGE_TARGETS)
formal: $(FORMAL_TARGETS)
mutants: $(MUTANTS_TARGETS)
pnr: $(PNR_TARGETS)
synth: $(SYNTH_TARGETS)

clean:
	rm -rf $(BUILD)
