# xtrig_matrix: make formal. SymbiYosys proves the crossing's and the map's properties
# unbounded (xtrig/formal/*.sby, every task of every job: abc pdr on the two-clock harnesses,
# k-induction on the one-clock ones) and reaches their cover statements; the target fails
# unless each task's folder holds sby's PASS marker.

XT_FORMAL_DIR   := xtrig/formal
XT_FORMAL_JOBS  := xtrig_hs xtrig_merge xtrig_port_in xtrig_port_out xtrig_map
XT_FORMAL_BUILD := $(abspath $(BUILD))/formal_xtrig

FORMAL_TARGETS += formal-xtrig

.PHONY: formal-xtrig

# A task passes only with sby's PASS marker in its work folder: an error, a failed or an
# undecided proof, or a task that did not run leaves none.
formal-xtrig: tools-formal
	@mkdir -p $(XT_FORMAL_BUILD)
	@status=0; for job in $(XT_FORMAL_JOBS); do \
	  tasks=$$(cd $(XT_FORMAL_DIR) && sby --dumptasks $$job.sby) \
	    || { echo "$$job: unreadable"; exit 1; }; \
	  rm -rf $(XT_FORMAL_BUILD)/$$job $(XT_FORMAL_BUILD)/$${job}_*; \
	  (cd $(XT_FORMAL_DIR) && sby -f -j 2 --prefix $(XT_FORMAL_BUILD)/$$job $$job.sby) \
	    > $(XT_FORMAL_BUILD)/$$job.log 2>&1; \
	  dirs=$(XT_FORMAL_BUILD)/$$job; \
	  if [ -n "$$tasks" ]; then \
	    dirs=$$(for task in $$tasks; do echo $(XT_FORMAL_BUILD)/$${job}_$$task; done); fi; \
	  for dir in $$dirs; do \
	    if [ -f $$dir/PASS ]; then echo "PASS $$(basename $$dir)"; \
	    else echo "FAIL $$(basename $$dir) (see $(XT_FORMAL_BUILD)/$$job.log)"; status=1; fi; \
	  done; \
	done; exit $$status
