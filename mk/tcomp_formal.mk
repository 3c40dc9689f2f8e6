# trace_comp: make formal. SymbiYosys proves the packer's properties unbounded (tcomp/formal,
# every task of every job); the target fails unless each task's folder holds sby's PASS marker.

TCOMP_FORMAL_DIR   := tcomp/formal
TCOMP_FORMAL_JOBS  := tc_pack
TCOMP_FORMAL_BUILD := $(abspath $(BUILD))/formal_tcomp

FORMAL_TARGETS += formal-tcomp

.PHONY: formal-tcomp

# A task passes only with sby's PASS marker in its work folder: an error, a failed or an
# undecided proof, or a task that did not run leaves none.
formal-tcomp: tools-formal
	@mkdir -p $(TCOMP_FORMAL_BUILD)
	@status=0; for job in $(TCOMP_FORMAL_JOBS); do \
	  tasks=$$(cd $(TCOMP_FORMAL_DIR) && sby --dumptasks $$job.sby) \
	    || { echo "$$job: unreadable"; exit 1; }; \
	  rm -rf $(TCOMP_FORMAL_BUILD)/$$job $(TCOMP_FORMAL_BUILD)/$${job}_*; \
	  (cd $(TCOMP_FORMAL_DIR) && sby -f -j 2 --prefix $(TCOMP_FORMAL_BUILD)/$$job $$job.sby) \
	    > $(TCOMP_FORMAL_BUILD)/$$job.log 2>&1; \
	  dirs=$(TCOMP_FORMAL_BUILD)/$$job; \
	  if [ -n "$$tasks" ]; then \
	    dirs=$$(for task in $$tasks; do echo $(TCOMP_FORMAL_BUILD)/$${job}_$$task; done); fi; \
	  for dir in $$dirs; do \
	    if [ -f $$dir/PASS ]; then echo "PASS $$(basename $$dir)"; \
	    else echo "FAIL $$(basename $$dir) (see $(TCOMP_FORMAL_BUILD)/$$job.log)"; status=1; fi; \
	  done; \
	done; exit $$status
