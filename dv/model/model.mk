# ============================================================================
# model.mk  Reference model library, self-test and offline runner
# ============================================================================

MODEL_DIR     := dv/model
MODEL_BUILD   := build/model
MODEL_CC      ?= gcc
MODEL_CFLAGS  := -O2 -Wall -Wextra -Werror -std=gnu11 -fPIC
MODEL_SOURCES := $(addprefix $(MODEL_DIR)/,hce_model.c hce_model_event.c hce_model_tap.c \
                   hce_model_seq.c hce_model_dsp.c hce_model_noise.c)
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_LIB     := $(MODEL_BUILD)/libhce_model.so

# A file list without the model sources, for runs that load the library
model_files_f = grep -v -x -F $(addprefix -e ,$(MODEL_SOURCES)) $(1) > $(2)

.PHONY: model-selftest model-lib model-cli

# Library for the testbench
$(MODEL_LIB): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SOURCES) -lm

model-lib: $(MODEL_LIB)

# Self-test
$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SOURCES) -lm

model-selftest: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

# Offline runner for the accuracy scripts
$(MODEL_BUILD)/hce_model_cli: $(MODEL_DIR)/hce_model_cli.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/hce_model_cli.c $(MODEL_SOURCES) -lm

model-cli: $(MODEL_BUILD)/hce_model_cli
