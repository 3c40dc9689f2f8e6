# survey_probe: make formal. SymbiYosys proves the key control properties (formal/*.sby, every
# task of every job, unbounded by k-induction) and reaches every cover statement (sp_cover);
# the target fails unless each task ends in PASS.

SP_FORMAL_JOBS  := sp_cfg_seq sp_order sp_gnt_lat sp_trace_buf sp_slave sp_cover
SP_FORMAL_BUILD := $(abspath $(BUILD))/formal

FORMAL_TARGETS += formal-survey_probe

.PHONY: formal-survey_probe tools-formal

tools-formal:
	@for tool in sby yosys yosys-smtbmc bitwuzla; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# A task passes only with sby's PASS marker in its work folder: an error, a failed or an
# undecided proof, or a task that did not run leaves none.
formal-survey_probe: tools-formal
	@mkdir -p $(SP_FORMAL_BUILD)
	@status=0; for job in $(SP_FORMAL_JOBS); do \
	  tasks=$$(cd formal && sby --dumptasks $$job.sby) || { echo "$$job: unreadable"; exit 1; }; \
	  rm -rf $(SP_FORMAL_BUILD)/$$job $(SP_FORMAL_BUILD)/$${job}_*; \
	  (cd formal && sby -f -j 2 --prefix $(SP_FORMAL_BUILD)/$$job $$job.sby) \
	    > $(SP_FORMAL_BUILD)/$$job.log 2>&1; \
	  dirs=$(SP_FORMAL_BUILD)/$$job; \
	  if [ -n "$$tasks" ]; then \
	    dirs=$$(for task in $$tasks; do echo $(SP_FORMAL_BUILD)/$${job}_$$task; done); fi; \
	  for dir in $$dirs; do \
	    if [ -f $$dir/PASS ]; then echo "PASS $$(basename $$dir)"; \
	    else echo "FAIL $$(basename $$dir) (see $(SP_FORMAL_BUILD)/$$job.log)"; status=1; fi; \
	  done; \
	done; exit $$status
