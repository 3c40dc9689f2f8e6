# xtrig_matrix (cross-trigger matrix): lint, test, elab and synth.

XT_TOP     := xtrig_matrix
XT_RTL_F   := xtrig/rtl/xtrig_matrix.f
XT_RTL_SRC := $(addprefix xtrig/rtl/,$(shell grep -v '^\s*\#' $(XT_RTL_F)))
# Elaborated parameter sets, name=overrides (PORT_ASYNC as a decimal bit mask).
XT_ELAB_SETS := \
  default= \
  p2=PORTS:2,PORT_ASYNC:2 \
  p16=PORTS:16,CHANNELS:8,EXT_IN:4,EXT_OUT:4,PORT_ASYNC:43690,LOG_DEPTH:64 \
  c1=CHANNELS:1,EXT_IN:0,EXT_OUT:0,PORT_ASYNC:5 \
  c8=CHANNELS:8,EXT_IN:4,EXT_OUT:0,PORT_ASYNC:15,LOG_DEPTH:2 \
  sync=PORT_ASYNC:0,EXT_IN:0,EXT_OUT:4

LINT_TARGETS  += lint-xtrig
TEST_TARGETS  += test-xtrig
ELAB_TARGETS  += elab-xtrig
SYNTH_TARGETS += synth-xtrig

.PHONY: lint-xtrig test-xtrig elab-xtrig synth-xtrig

# Lint at the defaults, then Verilator again at the smallest and largest sets.
lint-xtrig: tools-lint
	verilator --lint-only -Wall --top-module $(XT_TOP) xtrig/rtl/lint.vlt $(XT_RTL_SRC)
	verilator --lint-only -Wall --top-module $(XT_TOP) -GPORTS=2 -GCHANNELS=1 -GEXT_IN=0 \
	  -GEXT_OUT=0 "-GPORT_ASYNC=16'h2" -GLOG_DEPTH=2 xtrig/rtl/lint.vlt $(XT_RTL_SRC)
	verilator --lint-only -Wall --top-module $(XT_TOP) -GPORTS=16 -GCHANNELS=8 -GEXT_IN=4 \
	  -GEXT_OUT=4 "-GPORT_ASYNC=16'hAAAA" -GLOG_DEPTH=64 xtrig/rtl/lint.vlt $(XT_RTL_SRC)
	slang --top $(XT_TOP) -Wextra --error-limit=50 $(XT_RTL_SRC)
	@status=0; for file in $(XT_RTL_SRC); do \
	  verible-verilog-format --verify $$file || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

test-xtrig: tools-test
	$(PYTHON) -m pytest -q common/tests/cdc xtrig/tests

elab-xtrig: tools-elab
	@mkdir -p $(BUILD)/elab_xtrig
	@for set in $(XT_ELAB_SETS); do \
	  name=$${set%%=*}; overrides=$${set#*=}; \
	  args=$$(echo "$$overrides" | tr ',' ' ' | sed -e 's/\([A-Z_]*\):\([0-9]*\)/-G \1=\2/g'); \
	  echo "elab-xtrig: $$name $$args"; \
	  yosys -q -l $(BUILD)/elab_xtrig/yosys_$$name.log -p \
	    "read_slang --top $(XT_TOP) $$args $(XT_RTL_SRC); tcl xtrig/flow/elab.tcl" \
	    || exit 1; \
	done

# The stock flow's synthesis and floorplan at the defaults, then the report reader.
synth-xtrig: tools-pnr
	@mkdir -p $(BUILD)/synth_xtrig
	$(MAKE) -C $(BUILD)/synth_xtrig -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/xtrig/flow/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth_xtrig floorplan
	$(PYTHON) flow/synth_report.py $(BUILD)/synth_xtrig xtrig_matrix
