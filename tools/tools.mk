# Tool commands of the flow. Every other file refers to these variables only.

# simulator: compile and run in one step
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
# SIM_RUN <file list> <top> <seed> <plusargs>
SIM_RUN = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)

# elaboration check: latches, loops, undriven and multiply driven nets
ELAB = gatesyn lint --rules chip --no-latches

# synthesis
SYNTH = gatesyn
