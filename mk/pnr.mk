# make pnr: the stock OpenROAD flow on ASAP7 (outside the per-landing checks: about an hour),
# then the report reader, which fails on any routing violation or negative slack at either
# corner.

PNR_TARGETS += pnr-survey_probe

.PHONY: pnr-survey_probe tools-pnr

tools-pnr:
	@test -n "$(FLOW_HOME)" || { echo "missing: FLOW_HOME (OpenROAD flow scripts)"; exit 1; }
	@for tool in openroad yosys; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

pnr-survey_probe: tools-pnr
	@mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr
	$(PYTHON) flow/pnr_report.py $(BUILD)/pnr
