# ============================================================================
# cir.mk  CIR accumulator NumPy cross-check and physical cases
# ============================================================================

CIR_PYTHON ?= python3

.PHONY: cir-crosscheck cir-physical

# The runner comes from the model's own makefile
cir-crosscheck: cir-model-cli
	$(CIR_PYTHON) dv/cir/cross_check.py --runner $(CIR_MODEL_BUILD)/hce_cir_model_cli

cir-physical:
	$(CIR_PYTHON) dv/cir/physical.py
