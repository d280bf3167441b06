# Tool bindings for the make flow

# Tools that the flow cannot run without
TOOLS_REQUIRED := gatesyn poppy

# Elaborate the design and refuse latches, loops, undriven and multiply driven nets.
# Arguments: top modules, file list.
ELAB_CMD = gatesyn lint $(foreach top,$(1),--top $(top)) --rules chip --no-latches -f $(2)

# Elaborate a testbench in four states. Arguments: file list, top.
SIM4_ELAB_CMD = poppy elab -f $(1) --top $(2) --timescale 1ns/1ps

# Compile and run a testbench in four states, failing on $error or an assertion.
# Arguments: file list, top, seed.
SIM4_RUN_CMD = poppy sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps
include tools/synth.mk
include tools/pnr.mk
