# snap_chain: lint, test, elab and synth of the state snapshot chain.

SNAP_TOP       := snap_chain
SNAP_RTL_F     := snap/rtl/snap_chain.f
SNAP_MODELS_F  := common/tests/models/models.f
SNAP_RTL_SRC   := $(addprefix snap/rtl/,$(shell grep -v '^\s*\#' $(SNAP_RTL_F)))
SNAP_MODEL_SRC := $(addprefix common/tests/models/,$(shell grep -v '^\s*\#' $(SNAP_MODELS_F)))
# Elaboration wrapper: a chain of mixed segment widths and ids.
SNAP_ELAB_WRAP := snap/flow/snap_elab_mixed.sv
# Elaborated sets, name=top,PARAM=value,...: the default (one fakeram_256x128), the narrowest
# and widest chains, 1-bit segments on a flop memory, 512-bit segments, 32 segments on four
# macros, one segment in the smallest memory, a fakeram7_64x256 memory, and mixed tables.
SNAP_ELAB_SETS := default=snap_chain \
  chain_w1=snap_chain,CHAIN_W=1 \
  chain_w32=snap_chain,CHAIN_W=32 \
  seg_w1_flops=snap_chain,SEG_W=1,SNAP_WORDS=128 \
  seg_w512=snap_chain,SEGMENTS=4,SEG_W=512 \
  segments32=snap_chain,SEGMENTS=32,CHAIN_W=16,SNAP_WORDS=4096 \
  segments1=snap_chain,SEGMENTS=1,SEG_W=8,SNAP_WORDS=8 \
  words256=snap_chain,SEG_W=32,SNAP_WORDS=256 \
  mixed=snap_elab_mixed \
  mixed_w4=snap_elab_mixed,CHAIN_W=4
SNAP_MACROS    := fakeram_256x128 fakeram7_64x256

LINT_TARGETS  += lint-snap
TEST_TARGETS  += test-snap
ELAB_TARGETS  += elab-snap
SYNTH_TARGETS += synth-snap

.PHONY: lint-snap test-snap elab-snap synth-snap

lint-snap: tools-lint
	verilator --lint-only -Wall --top-module $(SNAP_TOP) snap/rtl/lint.vlt $(SNAP_RTL_SRC) $(SNAP_MODEL_SRC)
	slang --top $(SNAP_TOP) -Wextra --error-limit=50 $(SNAP_RTL_SRC) $(SNAP_MODEL_SRC)
	@status=0; for file in $(SNAP_RTL_SRC) $(SNAP_ELAB_WRAP); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-snap: tools-test
	$(PYTHON) -m pytest -q snap/tests

# Each set is read with the macros as black boxes, as in the layout flow.
elab-snap: tools-elab
	@mkdir -p $(BUILD)/elab_snap
	@for set in $(SNAP_ELAB_SETS); do \
	  name=$${set%%=*}; spec=$${set#*=}; top=$${spec%%,*}; \
	  overrides=$$(echo "$$spec," | cut -d, -f2- | tr ',' ' ' | sed 's/\([A-Z_0-9]*=[0-9]*\)/-G \1/g'); \
	  echo "elab-snap: $$name ($$top $$overrides)"; \
	  SNAP_ELAB_TOP=$$top yosys -q -l $(BUILD)/elab_snap/yosys_$$name.log -p \
	    "read_slang --top $$top $$overrides $(addprefix --blackboxed-module ,$(SNAP_MACROS)) $(SNAP_RTL_SRC) $(SNAP_MODEL_SRC) $(SNAP_ELAB_WRAP); tcl snap/flow/elab.tcl" \
	    || exit 1; \
	done

synth-snap: tools-pnr
	@mkdir -p $(BUILD)/synth_snap
	$(MAKE) -C $(BUILD)/synth_snap -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/snap/flow/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth_snap floorplan
	$(PYTHON) flow/synth_report.py $(BUILD)/synth_snap snap_chain
