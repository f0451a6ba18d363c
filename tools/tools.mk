# Tool commands for the simulator, synthesis and elaboration

SIM ?= poppy
SYNTH_TOOL ?= gatesyn

# Run one simulation: $(1) file list, $(2) top, $(3) parameters, $(4) plusargs and options
SIM_RUN = $(SIM) sim -f $(1) --top $(2) $(addprefix -G ,$(3)) $(4)

# Elaborate one build and refuse latches, loops, undriven and multiply driven nets
ELAB_RUN = $(SYNTH_TOOL) lint --top akg_slc --rules chip --no-latches -Irtl $(addprefix -G ,$(1)) -f $(RTL_F)

# Test list runner for the simulator
TEST_RUNNER := tools/run_tests.sh

# Refuse to run without the tools this file names
check-tools:
	@command -v $(SIM) >/dev/null || { echo "missing tool: $(SIM)"; exit 1; }
	@command -v $(SYNTH_TOOL) >/dev/null || { echo "missing tool: $(SYNTH_TOOL)"; exit 1; }

include tools/synth.mk
include tools/equiv.mk
include tools/pnr.mk
