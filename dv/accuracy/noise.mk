# ============================================================================
# noise.mk  Noise source statistics from unit simulation dumps
# ============================================================================

ifeq ($(origin SIM_DEFINES),undefined)
include tools/tools.mk
endif

NOISE_DIR    ?= build/noise/stats
NOISE_SEED   ?= 1
# 2.0, 100.0 and 6144.0 DAC LSB rms. The last one keeps 5 sigma inside nu.
NOISE_LEVELS ?= 02000 46400 C1800

NOISE_DUMPS := $(foreach level,$(NOISE_LEVELS),$(NOISE_DIR)/nu_$(level).txt)

.PHONY: noise-stats

noise-stats: $(NOISE_DUMPS)
	python3 dv/accuracy/noise_stats.py \
	  $(foreach level,$(NOISE_LEVELS),--dump $(level)=$(NOISE_DIR)/nu_$(level).txt)

# One unit simulation per level, 2^20 samples of output 0 from reset
$(NOISE_DIR)/nu_%.txt: dv/unit/noise/files.f dv/unit/noise/tb_noise.sv dv/unit/noise/tb_noise_model.c \
                       $(wildcard rtl/hce_noise*.v) rtl/include/hce_noise_table.vh
	@mkdir -p $(NOISE_DIR)
	$(SIM) -f dv/unit/noise/files.f --top tb_noise $(call SIM_SEED,$(NOISE_SEED)) $(SIM_DEFINES) \
	  +dump=$@.part +level=$* > $(NOISE_DIR)/sim_$*.log 2>&1 || (tail -20 $(NOISE_DIR)/sim_$*.log; exit 1)
	@grep -q "^TEST PASSED" $(NOISE_DIR)/sim_$*.log || (tail -20 $(NOISE_DIR)/sim_$*.log; exit 1)
	@mv $@.part $@
