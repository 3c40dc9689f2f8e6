# make pnr: the stock OpenROAD flow on ASAP7 (outside the per-landing checks: about an hour),
# the port timing step (setup and hold slack of the port paths per corner), the report reader
# (routing violations, setup and hold slack at both corners, overall and at the ports), then
# the two netlist runs on the flow's synthesized netlist: one top-level test (cocotb on
# Verilator) and the start-from-X reset check (Icarus). netlist-survey_probe reruns the two
# netlist runs alone on an existing flow work folder: make netlist-survey_probe SP_PNR_WORK=<folder>.

PNR_TARGETS += pnr-survey_probe

SP_PNR_WORK    ?= $(BUILD)/pnr
SP_PNR_ABS     := $(abspath $(SP_PNR_WORK))
SP_NETLIST     ?= $(SP_PNR_ABS)/results/asap7/survey_probe/base/1_2_yosys.v
SP_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
SP_NETLIST_OUT := $(abspath $(BUILD))/netlist

.PHONY: pnr-survey_probe netlist-survey_probe netlist-top-survey_probe \
  netlist-x-survey_probe tools-pnr tools-netlist

tools-pnr:
	@test -n "$(FLOW_HOME)" || { echo "missing: FLOW_HOME (OpenROAD flow scripts)"; exit 1; }
	@for tool in openroad yosys; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# The standard cells' models come with the flow; the netlist with a finished synthesis.
tools-netlist: tools-test
	@test -n "$(FLOW_HOME)" || { echo "missing: FLOW_HOME (OpenROAD flow scripts)"; exit 1; }
	@test -n "$(SP_CELL_MODELS)" || { \
	  echo "missing: ASAP7 standard-cell Verilog models under $(FLOW_HOME)"; exit 1; }
	@for tool in iverilog vvp; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@test -f "$(SP_NETLIST)" || { echo "missing synthesized netlist: $(SP_NETLIST)"; exit 1; }

# Every step runs even when one before it fails (a failed flow leaves its reports or its
# netlist missing, which fails the steps after it); any failure fails the target.
pnr-survey_probe: tools-pnr
	@mkdir -p $(SP_PNR_ABS)
	@status=0; \
	$(MAKE) -C $(SP_PNR_ABS) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(SP_PNR_ABS) || { echo "make pnr: the layout flow failed"; status=1; }; \
	rm -f $(SP_PNR_ABS)/reports/asap7/survey_probe/base/6_port_timing.rpt; \
	$(MAKE) -C $(SP_PNR_ABS) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(SP_PNR_ABS) RUN_SCRIPT=$(CURDIR)/flow/port_timing.tcl \
	  RUN_LOG_NAME_STEM=6_port_timing run || { echo "make pnr: the port timing step failed"; status=1; }; \
	$(PYTHON) flow/pnr_report.py $(SP_PNR_ABS) || status=1; \
	$(MAKE) --no-print-directory netlist-survey_probe SP_PNR_WORK=$(SP_PNR_ABS) || status=1; \
	exit $$status

netlist-survey_probe:
	@status=0; \
	$(MAKE) --no-print-directory netlist-top-survey_probe || status=1; \
	$(MAKE) --no-print-directory netlist-x-survey_probe || status=1; \
	if [ $$status -eq 0 ]; then echo "netlist runs: passed"; else echo "netlist runs: FAILED"; fi; \
	exit $$status

# The top bench's capture-and-readout case on the netlist, expected values from the model.
# The RTL's property modules are not bound (SP_RTL_ASSERT=0): the netlist has no RTL modules.
netlist-top-survey_probe: tools-netlist
	SP_NETLIST=$(abspath $(SP_NETLIST)) SP_CELL_MODELS="$(SP_CELL_MODELS)" \
	  SP_BUILD_ROOT=$(SP_NETLIST_OUT) SP_RTL_ASSERT=0 \
	  $(PYTHON) -m pytest -q -p no:cacheprovider --rootdir=$(CURDIR) tests/netlist/netlist_top.py

# Icarus starts every net and flop at X; a compile error, a simulator error, an unknown control
# output or a missing PASS line fails.
netlist-x-survey_probe: tools-netlist
	@mkdir -p $(SP_NETLIST_OUT)/reset_x
	iverilog -g2012 -o $(SP_NETLIST_OUT)/reset_x/tb_reset_x.vvp -s tb_reset_x \
	  tests/netlist/tb_reset_x.sv $(SP_MODEL_SRC) $(SP_CELL_MODELS) $(abspath $(SP_NETLIST))
	@vvp -n $(SP_NETLIST_OUT)/reset_x/tb_reset_x.vvp > $(SP_NETLIST_OUT)/reset_x/run.log 2>&1; \
	  status=$$?; cat $(SP_NETLIST_OUT)/reset_x/run.log; \
	  test $$status -eq 0 || { echo "netlist reset check: vvp exit status $$status"; exit 1; }
	@grep -q "^PASS " $(SP_NETLIST_OUT)/reset_x/run.log || { \
	  echo "netlist reset check: no PASS line"; exit 1; }
