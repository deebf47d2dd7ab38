# ============================================================================
# noise.mk  Noise source statistics from unit simulation dumps
# ============================================================================

ifeq ($(origin SIM_DEFINES),undefined)
include tools/tools.mk
endif

NOISE_DIR    ?= build/noise/stats
NOISE_SEED   ?= 1
# 3.0, 100.0 and 6144.0 DAC LSB rms. The floor is the smallest accepted
# level, and the last one keeps 5 sigma inside nu.
NOISE_LEVELS ?= 03000 46400 C1800
# Generator seeds of output 0 as 128-bit hex, after its reset seed
NOISE_SEEDS  ?= reset \
                6A99B4ACCC623AF32E2AC13A8FF34781 \
                5C558274BE1E08BB1FE68F0281AF1549 \
                4E11503CAFD9D68311A25CCA736AE311

noise_dump    = $(NOISE_DIR)/nu_$(1)_$(2).txt
NOISE_DUMPS  := $(foreach level,$(NOISE_LEVELS),$(foreach seed,$(NOISE_SEEDS),$(call noise_dump,$(level),$(seed))))

.PHONY: noise-stats

NOISE_JOBS     ?= $(or $(JOBS),$(shell nproc))
NOISE_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# The dumps are made side by side, on the slots of the calling make if there
# is one
noise-stats:
	@$(MAKE) --no-print-directory -f $(NOISE_MAKEFILE) \
	  $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(NOISE_JOBS)) $(NOISE_DUMPS)
	python3 dv/accuracy/noise_stats.py \
	  $(foreach level,$(NOISE_LEVELS),$(foreach seed,$(NOISE_SEEDS),--dump $(level)=$(call noise_dump,$(level),$(seed))))

# One unit simulation per level and seed, 2^20 samples of output 0
noise_level = $(word 1,$(subst _, ,$(1)))
noise_seed  = $(filter-out reset,$(word 2,$(subst _, ,$(1))))

$(NOISE_DIR)/nu_%.txt: dv/unit/noise/files.f dv/unit/noise/tb_noise.sv dv/unit/noise/tb_noise_model.c \
                       $(wildcard rtl/hce_noise*.v) rtl/include/hce_noise_table.vh
	@mkdir -p $(NOISE_DIR)
	$(SIM) -f dv/unit/noise/files.f --top tb_noise $(call SIM_SEED,$(NOISE_SEED)) $(SIM_DEFINES) \
	  +dump=$@.part +level=$(call noise_level,$*) $(addprefix +seed=,$(call noise_seed,$*)) \
	  > $(NOISE_DIR)/sim_$*.log 2>&1 || (tail -20 $(NOISE_DIR)/sim_$*.log; exit 1)
	@grep -q "^TEST PASSED" $(NOISE_DIR)/sim_$*.log || (tail -20 $(NOISE_DIR)/sim_$*.log; exit 1)
	@mv $@.part $@
