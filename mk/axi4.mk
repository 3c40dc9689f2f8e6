# axi4_checker: lint and elab (the benches come with the block's tests).

AXI4_TOP       := axi4_checker
AXI4_RTL_F     := axi4/rtl/axi4_checker.f
AXI4_MODELS_F  := common/tests/models/models.f
AXI4_RTL_SRC   := $(addprefix axi4/rtl/,$(shell grep -v '^\s*\#' $(AXI4_RTL_F)))
AXI4_MODEL_SRC := $(addprefix common/tests/models/,$(shell grep -v '^\s*\#' $(AXI4_MODELS_F)))
# Elaboration wrapper: builds the channel structs of a width set for the top.
AXI4_ELAB_WRAP := axi4/flow/axi4_elab_wrap.sv
# Elaborated parameter sets, DATA_W:ID_W.
AXI4_ELAB_SETS := 32:4 64:4 128:4 1024:4 64:8
AXI4_MACROS    := fakeram_256x128 fakeram7_64x256

LINT_TARGETS += lint-axi4
TEST_TARGETS += test-axi4
ELAB_TARGETS += elab-axi4

.PHONY: lint-axi4 test-axi4 elab-axi4

lint-axi4: tools-lint
	verilator --lint-only -Wall --top-module $(AXI4_TOP) axi4/rtl/lint.vlt $(AXI4_RTL_SRC) $(AXI4_MODEL_SRC)
	slang --top $(AXI4_TOP) -Wextra --error-limit=50 $(AXI4_RTL_SRC) $(AXI4_MODEL_SRC)
	@status=0; for file in $(AXI4_RTL_SRC) $(AXI4_ELAB_WRAP); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-axi4: tools-test
	$(PYTHON) -m pytest -q axi4/tests

# Each set is read with the macros as black boxes, as in the layout flow.
elab-axi4: tools-elab
	@mkdir -p $(BUILD)/elab_axi4
	@for set in $(AXI4_ELAB_SETS); do \
	  data_w=$${set%%:*}; id_w=$${set##*:}; \
	  echo "elab-axi4: DATA_W=$$data_w ID_W=$$id_w"; \
	  yosys -q -l $(BUILD)/elab_axi4/yosys_d$${data_w}_i$${id_w}.log -p \
	    "read_slang --top axi4_elab_wrap -G DATA_W=$$data_w -G ID_W=$$id_w $(addprefix --blackboxed-module ,$(AXI4_MACROS)) $(AXI4_RTL_SRC) $(AXI4_MODEL_SRC) $(AXI4_ELAB_WRAP); tcl axi4/flow/elab.tcl" \
	    || exit 1; \
	done
