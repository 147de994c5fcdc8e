# Commands of the simulator, synthesis, router and equivalence checker.
# The Makefile names steps only; everything tool-specific is set here.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Simulation of one cocotb module: see run_cocotb.sh for its options
SIM_COCOTB = $(TOOLS_DIR)/run_cocotb.sh

# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches

# Full-size synthesis and timing
SYNTH = $(TOOLS_DIR)/synth.sh
