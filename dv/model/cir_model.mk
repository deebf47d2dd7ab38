# ============================================================================
# cir_model.mk  CIR reference model library, self-test and runner
# ============================================================================

CIR_MODEL_DIR     := dv/model
CIR_MODEL_BUILD   := build/model
CIR_MODEL_CC      ?= gcc
CIR_MODEL_CFLAGS  := -O2 -Wall -Wextra -Werror -std=gnu11 -fPIC
CIR_MODEL_SOURCES := $(addprefix $(CIR_MODEL_DIR)/,hce_cir_model.c hce_cir_model_dsp.c)
CIR_MODEL_HEADERS := $(addprefix $(CIR_MODEL_DIR)/,hce_cir_model.h hce_cir_model_priv.h)
CIR_MODEL_LIB     := $(CIR_MODEL_BUILD)/libhce_cir_model.so

.PHONY: cir-model-lib cir-model-selftest cir-model-cli

# Library for the testbench
$(CIR_MODEL_LIB): $(CIR_MODEL_SOURCES) $(CIR_MODEL_HEADERS)
	@mkdir -p $(CIR_MODEL_BUILD)
	$(CIR_MODEL_CC) $(CIR_MODEL_CFLAGS) -shared -o $@ $(CIR_MODEL_SOURCES)

cir-model-lib: $(CIR_MODEL_LIB)

# Self-test
$(CIR_MODEL_BUILD)/test_cir_model: $(CIR_MODEL_DIR)/test_cir_model.c $(CIR_MODEL_SOURCES) $(CIR_MODEL_HEADERS)
	@mkdir -p $(CIR_MODEL_BUILD)
	$(CIR_MODEL_CC) $(CIR_MODEL_CFLAGS) -o $@ $(CIR_MODEL_DIR)/test_cir_model.c $(CIR_MODEL_SOURCES)

cir-model-selftest: $(CIR_MODEL_BUILD)/test_cir_model
	$(CIR_MODEL_BUILD)/test_cir_model

# Offline runner for the NumPy cross-check
$(CIR_MODEL_BUILD)/hce_cir_model_cli: $(CIR_MODEL_DIR)/hce_cir_model_cli.c $(CIR_MODEL_SOURCES) $(CIR_MODEL_HEADERS)
	@mkdir -p $(CIR_MODEL_BUILD)
	$(CIR_MODEL_CC) $(CIR_MODEL_CFLAGS) -o $@ $(CIR_MODEL_DIR)/hce_cir_model_cli.c $(CIR_MODEL_SOURCES)

cir-model-cli: $(CIR_MODEL_BUILD)/hce_cir_model_cli
