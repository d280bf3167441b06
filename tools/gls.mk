# Gate-level simulation of the synthesized netlist in four states

POPPY ?= poppy
GLS_BUILD := build/gls
GLS_NETLIST = $(PNR_BUILD)/syn/$(PNR_TOP).v
GLS_CELLS = $(sort $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*RVT*.v)) \
  $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
GLS_SCENARIO ?= --scenario=idle-latency
GLS_HARNESS := $(GLS_BUILD)/top/Vpl_top_tb

.PHONY: gls gls-top gls-reset

gls: gls-reset gls-top

# Netlist, cell and macro models, and the package the testbenches import
$(GLS_BUILD)/netlist.f: FORCE
	@test -f $(GLS_NETLIST) || { echo "gls: $(GLS_NETLIST) is missing, run make pnr-netlist first" >&2; exit 1; }
	@mkdir -p $(@D)
	@printf '%s\n' rtl/pl_pkg.sv $(GLS_CELLS) $$(cat dv/macros/models.f) $(GLS_NETLIST) >$@

FORCE:

# Top-level harness on the netlist
gls-top: $(GLS_BUILD)/netlist.f
	@mkdir -p $(GLS_BUILD)/top
	@echo "gls: building the top-level harness on $(GLS_NETLIST)"
	@$(POPPY) verilate --cc --exe --build -O1 -Wno-fatal -j 2 --top-module pl_top_tb \
	  -f $< dv/top/pl_top_tb.sv $(filter %.cpp,$(TOP_HARNESS_SRC)) \
	  -CFLAGS "-O1 -std=c++17" -LDFLAGS -lz -Mdir $(GLS_BUILD)/top -o Vpl_top_tb \
	  >$(GLS_BUILD)/top/build.out 2>&1 || { tail -n 30 $(GLS_BUILD)/top/build.out; exit 1; }
	@echo "gls: running $(GLS_SCENARIO) on the netlist"
	@$(GLS_HARNESS) $(GLS_SCENARIO)

# Reset from unknown state, every control output known afterwards
gls-reset: $(GLS_BUILD)/netlist.f
	@echo "gls: reset of $(GLS_NETLIST) from unknown state"
	@$(POPPY) sim -f $< dv/gls/pl_gls_reset_tb.sv --top pl_gls_reset_tb --seed 1 \
	  --timescale 1ns/1ps -nospecify
