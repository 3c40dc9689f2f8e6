# survey-probe build: lint, test, elab. Each target fails if its tool is missing.

TOP       := survey_probe
RTL_F     := rtl/survey_probe.f
MODELS_F  := tests/models/models.f
RTL_SRC   := $(addprefix rtl/,$(shell grep -v '^\s*\#' $(RTL_F)))
MODEL_SRC := $(addprefix tests/models/,$(shell grep -v '^\s*\#' $(MODELS_F)))
PYTHON    ?= python3
BUILD     := build

export TMPDIR ?= /tmp

.PHONY: all lint test elab pnr clean tools-lint tools-test tools-elab tools-pnr

all: lint test elab

tools-lint:
	@for tool in verilator slang verible-verilog-format; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

tools-test:
	@command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
	@$(PYTHON) -c "import cocotb, cocotb_coverage, pytest" || { echo "missing: cocotb, cocotb-coverage or pytest"; exit 1; }

tools-elab:
	@command -v yosys >/dev/null || { echo "missing tool: yosys"; exit 1; }

lint: tools-lint
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt $(RTL_SRC) $(MODEL_SRC)
	slang --top $(TOP) -Wextra --error-limit=50 $(RTL_SRC) $(MODEL_SRC)
	@status=0; for file in $(RTL_SRC) $(MODEL_SRC); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test: tools-test
	$(PYTHON) -m pytest -q tests

elab: tools-elab
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p 'read_slang --top $(TOP) --blackboxed-module fakeram_256x128 $(RTL_SRC) $(MODEL_SRC); tcl flow/elab.tcl'

# The stock OpenROAD flow on ASAP7 (outside the per-landing checks: about an hour), then the
# report reader, which fails on any routing violation or negative slack at either corner.
tools-pnr:
	@test -n "$(FLOW_HOME)" || { echo "missing: FLOW_HOME (OpenROAD flow scripts)"; exit 1; }
	@for tool in openroad yosys; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

pnr: tools-pnr
	@mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr
	$(PYTHON) flow/pnr_report.py $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
