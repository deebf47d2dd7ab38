# ============================================================================
# accuracy.mk  Accuracy and latency measurement targets
# ============================================================================

ifeq ($(origin SIM_DEFINES),undefined)
include tools/tools.mk
endif

ACCURACY_FILES ?= dv/accuracy/files.f
ACCURACY_SEED  ?= $(or $(SEED),1)
ACCURACY_JOBS  ?= $(or $(JOBS),$(shell nproc))
SLOT           ?= $(CURDIR)/.ci/slot

.PHONY: accuracy accuracy-sim latency

# The scripts wait on their simulations, which take the job slots
accuracy:
	$(SLOT) --lend python3 dv/accuracy/measure.py --jobs $(ACCURACY_JOBS)

latency:
	$(SLOT) --lend python3 dv/accuracy/latency.py

# One simulation of the case held in CASE, a folder with its stimulus and plan
accuracy-sim:
	@test -n "$(CASE)" || (echo "accuracy-sim needs CASE=folder"; exit 1)
	$(SLOT) $(SIM) -f $(ACCURACY_FILES) --top tb_accuracy $(call SIM_SEED,$(ACCURACY_SEED)) $(SIM_DEFINES) \
	  +CASE=$(CASE) > $(CASE)/sim.log 2>&1 || (tail -20 $(CASE)/sim.log; exit 1)
	@grep -q "^RUN DONE" $(CASE)/sim.log || (tail -20 $(CASE)/sim.log; exit 1)
