# ============================================================================
# tools.mk  Commands of the team's simulator, synthesis and lint tools
# ============================================================================

# Simulation
SIM          ?= poppy sim
SIM_SEED      = --seed $(1)
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINES   = -DHCE_SIM
SIM_ELAB     ?= poppy elab
# Shared library of DPI functions, $(1) its file
SIM_DPI_LIB   = -sv_lib $(basename $(1))

# Lint
VERILATOR    ?= verilator
LINT_VLT      = $(VERILATOR) --lint-only -Wall --timing
SLANG        ?= slang
SLANG_LINT    = $(SLANG) -Wextra -Werror

# Lint runs: $(1) top module, $(2) file lists, $(3) waiver files
LINT_VLT_RUN   = $(LINT_VLT) --top-module $(1) $(3) $(addprefix -f ,$(2))
LINT_SLANG_RUN = $(SLANG_LINT) --top $(1) $(addprefix -f ,$(2))

# Elaboration check by the synthesis tool
ELAB_CHECK    = gatesyn lint --rules chip --no-latches

# Elaboration run: $(1) top module, $(2) file list, $(3) macro models, kept
# as black boxes and read as trusted files, $(4) macro module names
ELAB_RUN      = $(ELAB_CHECK) --top $(1) $(addprefix --ours ,$(3)) \
                $(addprefix --blackbox ,$(4)) -f $(2)
