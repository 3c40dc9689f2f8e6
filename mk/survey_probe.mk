# survey_probe: lint, test and elab.

SP_TOP       := survey_probe
SP_RTL_F     := rtl/survey_probe.f
SP_MODELS_F  := tests/models/models.f
SP_RTL_SRC   := $(addprefix rtl/,$(shell grep -v '^\s*\#' $(SP_RTL_F)))
SP_MODEL_SRC := $(addprefix tests/models/,$(shell grep -v '^\s*\#' $(SP_MODELS_F)))

LINT_TARGETS += lint-survey_probe
TEST_TARGETS += test-survey_probe
ELAB_TARGETS += elab-survey_probe

.PHONY: lint-survey_probe test-survey_probe elab-survey_probe tools-lint tools-test tools-elab

tools-lint:
	@for tool in verilator slang verible-verilog-format; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

tools-test:
	@command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
	@$(PYTHON) -c "import cocotb, cocotb_coverage, pytest" || { echo "missing: cocotb, cocotb-coverage or pytest"; exit 1; }

tools-elab:
	@command -v yosys >/dev/null || { echo "missing tool: yosys"; exit 1; }

lint-survey_probe: tools-lint
	verilator --lint-only -Wall --top-module $(SP_TOP) rtl/lint.vlt $(SP_RTL_SRC) $(SP_MODEL_SRC)
	slang --top $(SP_TOP) -Wextra --error-limit=50 $(SP_RTL_SRC) $(SP_MODEL_SRC)
	@status=0; for file in $(SP_RTL_SRC) $(SP_MODEL_SRC); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-survey_probe: tools-test
	$(PYTHON) -m pytest -q tests --ignore=tests/system

# Elaborated at the default depth (four macro banks) and at TRACE_DEPTH 64 (one macro with its
# upper address bits tied to 0), so that both RAM mappings pass the same checks.
SP_ELAB_DEPTHS := default 64

elab-survey_probe: tools-elab
	@mkdir -p $(BUILD)/elab
	@for depth in $(SP_ELAB_DEPTHS); do \
	  if [ $$depth = default ]; then override=; else override="-G TRACE_DEPTH=$$depth"; fi; \
	  echo "elab survey_probe, TRACE_DEPTH $$depth"; \
	  yosys -q -l $(BUILD)/elab/yosys_$$depth.log -p "read_slang --top $(SP_TOP) $$override --blackboxed-module fakeram_256x128 $(SP_RTL_SRC) $(SP_MODEL_SRC); tcl flow/elab.tcl" || exit 1; \
	done
