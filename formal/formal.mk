# ============================================================================
# formal.mk  Formal proof of the sequencer
# ============================================================================

SBY          ?= sby
FORMAL_BUILD ?= build/formal
# Longest first, as they wait for job slots in this order
FORMAL_TASKS ?= bmc cover local host fields group fetch

.PHONY: formal

# The tasks run side by side. Each must end in PASS, and a task that fails,
# times out or ends with an unknown status fails the target.
formal:
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(words $(FORMAL_TASKS)) -I '{}' sh -c \
	  'cd formal && $(SBY) -f hce_seq.sby {} -d $(CURDIR)/$(FORMAL_BUILD)/{} > $(CURDIR)/$(FORMAL_BUILD)/{}.log 2>&1'; \
	status=0; \
	for task in $(FORMAL_TASKS); do \
	  if grep -q "DONE (PASS, rc=0)" $(FORMAL_BUILD)/$$task.log; then \
	    echo "formal $$task passed"; \
	  else \
	    tail -20 $(FORMAL_BUILD)/$$task.log; echo "formal $$task FAILED"; status=1; \
	  fi; \
	done; \
	exit $$status
