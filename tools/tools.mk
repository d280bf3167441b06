# Tool bindings for the make flow

# Tools that the flow cannot run without
TOOLS_REQUIRED := gatesyn poppy

# Elaborate the design and refuse latches, loops, undriven and multiply driven nets,
# and fail on an indexed read that can pass the end of its array (SV-276), whose
# netlist value would be free. Arguments: top modules, file list.
ELAB_CMD = log=$$(gatesyn lint $(foreach top,$(1),--top $(top)) --rules chip --no-latches \
  -f $(2) 2>&1); status=$$?; printf '%s\n' "$$log"; \
  if [ $$status -ne 0 ]; then exit $$status; fi; \
  if printf '%s\n' "$$log" | grep -q '\[SV-276\]'; then \
    echo "elab: FAILED: an indexed read can pass the end of its array (SV-276)" >&2; exit 1; \
  fi

# Elaborate a testbench in four states. Arguments: file list, top.
SIM4_ELAB_CMD = poppy elab -f $(1) --top $(2) --timescale 1ns/1ps

# Compile and run a testbench in four states, failing on $error or an assertion.
# Arguments: file list, top, seed.
SIM4_RUN_CMD = poppy sim -f $(1) --top $(2) --seed $(3) --timescale 1ns/1ps
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gls.mk
