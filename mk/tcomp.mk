# trace_comp (lossless trace compressor): lint, test, elab and synth.

TCOMP_TOP       := trace_comp
TCOMP_RTL_F     := tcomp/rtl/trace_comp.f
TCOMP_MODELS_F  := common/tests/models/models.f
TCOMP_RTL_SRC   := $(addprefix tcomp/rtl/,$(shell grep -v '^\s*\#' $(TCOMP_RTL_F)))
TCOMP_MODEL_SRC := $(addprefix common/tests/models/,$(shell grep -v '^\s*\#' $(TCOMP_MODELS_F)))
# Elaboration wrapper: the top at one of its field tables (SET 0 default, SET 1 a 200-bit
# record on 256-bit words).
TCOMP_ELAB_WRAP := tcomp/flow/tcomp_elab_wrap.sv
# Elaborated sets, SET:RING_WORDS: the default (four 256 x 128 macros), eight macros, a
# ring in flops, and the wide table on eight 64 x 256 macros.
TCOMP_ELAB_SETS := 0:1024 0:2048 0:32 1:512
TCOMP_MACROS    := fakeram_256x128 fakeram7_64x256
# Further sets linted through the wrapper (a ring in flops, the wide table in flops and on
# macros, eight 256 x 128 macros).
TCOMP_LINT_SETS := 0:32 1:16 1:512 0:2048

LINT_TARGETS  += lint-tcomp
TEST_TARGETS  += test-tcomp
ELAB_TARGETS  += elab-tcomp
SYNTH_TARGETS += synth-tcomp

.PHONY: lint-tcomp test-tcomp elab-tcomp synth-tcomp

lint-tcomp: tools-lint
	verilator --lint-only -Wall --top-module $(TCOMP_TOP) tcomp/rtl/lint.vlt $(TCOMP_RTL_SRC) $(TCOMP_MODEL_SRC)
	slang --top $(TCOMP_TOP) -Wextra --error-limit=50 $(TCOMP_RTL_SRC) $(TCOMP_MODEL_SRC)
	@for set in $(TCOMP_LINT_SETS); do \
	  table=$${set%%:*}; ring=$${set##*:}; \
	  echo "lint-tcomp: SET=$$table RING_WORDS=$$ring"; \
	  verilator --lint-only -Wall --top-module tcomp_elab_wrap -GSET=$$table -GRING_WORDS=$$ring \
	    tcomp/rtl/lint.vlt $(TCOMP_RTL_SRC) $(TCOMP_MODEL_SRC) $(TCOMP_ELAB_WRAP) || exit 1; \
	done
	@status=0; for file in $(TCOMP_RTL_SRC) $(TCOMP_MODEL_SRC) $(TCOMP_ELAB_WRAP); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-tcomp: tools-test
	$(PYTHON) -m pytest -q tcomp/tests

# Each set is read with the macros as black boxes, as in the layout flow.
elab-tcomp: tools-elab
	@mkdir -p $(BUILD)/elab_tcomp
	@for set in $(TCOMP_ELAB_SETS); do \
	  table=$${set%%:*}; ring=$${set##*:}; \
	  echo "elab-tcomp: SET=$$table RING_WORDS=$$ring"; \
	  yosys -q -l $(BUILD)/elab_tcomp/yosys_s$${table}_r$${ring}.log -p \
	    "read_slang --top tcomp_elab_wrap -G SET=$$table -G RING_WORDS=$$ring $(addprefix --blackboxed-module ,$(TCOMP_MACROS)) $(TCOMP_RTL_SRC) $(TCOMP_MODEL_SRC) $(TCOMP_ELAB_WRAP); tcl tcomp/flow/elab.tcl" \
	    || exit 1; \
	done

# The stock flow's synthesis and floorplan at the default parameters, then the report reader.
synth-tcomp: tools-pnr
	@mkdir -p $(BUILD)/synth_tcomp
	$(MAKE) -C $(BUILD)/synth_tcomp -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/tcomp/flow/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth_tcomp floorplan
	$(PYTHON) flow/synth_report.py $(BUILD)/synth_tcomp trace_comp
