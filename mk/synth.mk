# make synth: the stock OpenROAD flow's synthesis and floorplan of each companion block on
# ASAP7 at its stated clock (outside the per-landing checks), then the report reader, which
# prints the cell count, the slack before placement and the worst register path, and fails
# on negative setup slack or a missing report. Layout sign-off (make pnr) comes with each
# block's release.

SYNTH_TARGETS += synth-ddr3 synth-axi4

.PHONY: synth-ddr3 synth-axi4

synth-ddr3: tools-pnr
	@mkdir -p $(BUILD)/synth_ddr3
	$(MAKE) -C $(BUILD)/synth_ddr3 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/ddr3/flow/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth_ddr3 floorplan
	$(PYTHON) flow/synth_report.py $(BUILD)/synth_ddr3 ddr3_timing_checker

synth-axi4: tools-pnr
	@mkdir -p $(BUILD)/synth_axi4
	$(MAKE) -C $(BUILD)/synth_axi4 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/axi4/flow/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth_axi4 floorplan
	$(PYTHON) flow/synth_report.py $(BUILD)/synth_axi4 axi4_checker
