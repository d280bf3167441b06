# Layout through the OpenROAD flow, run by laypnr

LAYPNR ?= laypnr
PNR_TOP ?= pl_top
PNR_BUILD = $(CURDIR)/build/pnr/$(PNR_TOP)
PNR_RESULTS = $(PNR_BUILD)/results/asap7/$(PNR_TOP)/base
PNR_SDC = $(if $(filter pl_top,$(PNR_TOP)),syn/pl_top.sdc,syn/pl_unit.sdc)
PNR_SIZES = $(if $(filter pl_top,$(PNR_TOP)),$(PNR_PARAMS),)

# The flow would otherwise synthesize again; -o marks the netlist and constraints as made
PNR_FLOW = $(MAKE) -C $(PNR_BUILD) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_BUILD) \
  PL_TOP=$(PNR_TOP) PL_ROOT=$(CURDIR) PL_NETLIST=$(PNR_RESULTS)/1_2_yosys.v \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-netlist

# Synthesize the block at the layout sizes, with the stages for the equivalence check
pnr-netlist:
	@mkdir -p $(PNR_BUILD)/syn
	@if [ "$(PNR_TOP)" = pl_top ]; then \
	  test -f rtl/pl_top.f || { echo "pnr: rtl/pl_top.f does not exist" >&2; exit 1; }; \
	  printf '%s\n' "-f rtl/common/ram_macros.f" "-f rtl/pl_top.f" >$(PNR_BUILD)/syn/files.f; \
	else \
	  { echo "-f rtl/common/ram_macros.f"; echo rtl/pl_pkg.sv; \
	    for area in $(SYN_AREAS); do \
	      if [ -f rtl/$$area/files.f ]; then echo "-f rtl/$$area/files.f"; fi; \
	    done; } >$(PNR_BUILD)/syn/files.f; \
	fi
	@echo "pnr: synthesizing $(PNR_TOP) with sizes '$(PNR_SIZES)'"
	@$(call SYN_RUN,$(PNR_TOP),$(PNR_BUILD)/syn/files.f,$(PNR_SDC),$(PNR_BUILD)/syn,$(PNR_SIZES),$(PNR_BUILD)/syn/stages)

pnr: pnr-netlist
	@command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found" >&2; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_BUILD)/syn/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: laying out $(PNR_TOP) in $(PNR_BUILD), log in $(PNR_BUILD)/flow.log"
	@$(PNR_FLOW) >$(PNR_BUILD)/flow.log 2>&1 || { tail -n 30 $(PNR_BUILD)/flow.log; exit 1; }
	@python3 syn/check_layout.py $(PNR_BUILD) $(PNR_TOP)
