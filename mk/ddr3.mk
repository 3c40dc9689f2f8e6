# ddr3_timing_checker: lint, test and elab.

DDR3_TOP       := ddr3_timing_checker
DDR3_RTL_F     := ddr3/rtl/ddr3_timing_checker.f
DDR3_MODELS_F  := common/tests/models/models.f
DDR3_RTL_SRC   := $(addprefix ddr3/rtl/,$(shell grep -v '^\s*\#' $(DDR3_RTL_F)))
DDR3_MODEL_SRC := $(addprefix common/tests/models/,$(shell grep -v '^\s*\#' $(DDR3_MODELS_F)))
# Elaboration wrapper: builds the slot struct of a RANKS/ROW_W set for the top.
DDR3_ELAB_WRAP := ddr3/flow/ddr3_elab_wrap.sv
# Elaborated parameter sets, PHASES:RANKS.
DDR3_ELAB_SETS := 1:1 2:1 4:1 1:2 2:2 4:2
DDR3_MACROS    := fakeram_256x128 fakeram7_64x256

LINT_TARGETS += lint-ddr3
TEST_TARGETS += test-ddr3
ELAB_TARGETS += elab-ddr3

.PHONY: lint-ddr3 test-ddr3 elab-ddr3

lint-ddr3: tools-lint
	verilator --lint-only -Wall --top-module $(DDR3_TOP) ddr3/rtl/lint.vlt $(DDR3_RTL_SRC) $(DDR3_MODEL_SRC)
	slang --top $(DDR3_TOP) -Wextra --error-limit=50 $(DDR3_RTL_SRC) $(DDR3_MODEL_SRC)
	@status=0; for file in $(DDR3_RTL_SRC) $(DDR3_MODEL_SRC) $(DDR3_ELAB_WRAP); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-ddr3: tools-test
	$(PYTHON) -m pytest -q ddr3/tests

# Each set is read with the macros as black boxes, as in the layout flow.
elab-ddr3: tools-elab
	@mkdir -p $(BUILD)/elab_ddr3
	@for set in $(DDR3_ELAB_SETS); do \
	  phases=$${set%%:*}; ranks=$${set##*:}; \
	  echo "elab-ddr3: PHASES=$$phases RANKS=$$ranks"; \
	  yosys -q -l $(BUILD)/elab_ddr3/yosys_p$${phases}_r$${ranks}.log -p \
	    "read_slang --top ddr3_elab_wrap -G PHASES=$$phases -G RANKS=$$ranks $(addprefix --blackboxed-module ,$(DDR3_MACROS)) $(DDR3_RTL_SRC) $(DDR3_MODEL_SRC) $(DDR3_ELAB_WRAP); tcl ddr3/flow/elab.tcl" \
	    || exit 1; \
	done
