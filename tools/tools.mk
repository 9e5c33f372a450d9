# ============================================================================
# tools.mk : commands of the proprietary flow
# ============================================================================

# Simulation. One thread a run: the test runner runs one test per core, and
# runs of several threads each spin against one another on a full machine.
SIM               := poppy sim --threads 1
SIM_ELAB          := poppy elab
SIM_SEED_OPT      := --seed
SIM_RANDINIT_OPT  := --two-state=random:%SEED% --two-state-module %DUT%
SIM_ASSERT_DEFINE := +define+ETM_ASSERT

# Compile kept in a folder and shared by the runs of one testbench and build.
# The simulator keeps none for a testbench with C sources or a random start.
SIM_CACHE_OPT     := --cache

# Synthesis lint for elaboration checks
ELAB_LINT         := gatesyn lint --rules chip --no-latches

export SIM SIM_ELAB SIM_SEED_OPT SIM_RANDINIT_OPT SIM_ASSERT_DEFINE SIM_CACHE_OPT ELAB_LINT

.PHONY: tools-check
tools-check:
	@bash tools/check.sh
include tools/synth.mk
include tools/gate.mk
