# ============================================================================
# tools.mk  Commands of the team's simulator, synthesis and lint tools
# ============================================================================

# Simulation
SIM          ?= poppy sim
SIM_SEED      = --seed $(1)
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINES   = -DHCE_SIM

# Lint
VERILATOR    ?= verilator
LINT_VLT      = $(VERILATOR) --lint-only -Wall --timing
SLANG        ?= slang

# Elaboration check by the synthesis tool
ELAB_CHECK    = gatesyn lint --rules chip --no-latches
