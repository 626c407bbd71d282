# Tool commands of the house flow, included by the Makefile

# Simulator
HOUSE_SIM_RUN ?= poppy sim
HOUSE_SIM_LINT ?= poppy sim --lint-only

# Structural checks of the synthesis reader: latches, loops, undriven and
# multiply driven nets
SYNTH_LINT ?= gatesyn lint --rules chip --no-latches

# Synthesis
SYNTH ?= gatesyn
