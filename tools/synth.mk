# Synthesis and timing at the slow corner

include syn/asap7.mk

SYN_BUILD := build/syn
SYN_THREADS ?= $(shell nproc)
SYN_PARAMS ?=
SYN_AREAS := common ingress lane output control

# Full design with its own constraints, or one unit under the unit constraints
SYN_ENV = SYN_LIBS="$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)" \
  SYN_LEFS="$(ASAP7_LEFS) $(ASAP7_MACRO_LEFS)" \
  SYN_DONT_USE="$(ASAP7_DONT_USE)" \
  SYN_DEFINES="PL_RAM_MACROS" \
  SYN_THREADS="$(SYN_THREADS)"

# Run the synthesis script. Arguments: top, file list, constraints, output folder and
# top-level parameters (SYN_PARAMS when not given).
SYN_RUN = SYN_TOP=$(1) SYN_FILELIST=$(2) SYN_SDC=$(3) SYN_OUT=$(4) $(SYN_ENV) \
  SYN_PARAMS="$(or $(5),$(SYN_PARAMS))" \
  gatesyn tools/synth.tcl 2>&1 | tee $(4)/synth.log; exit $${PIPESTATUS[0]}

.PHONY: synth synth-unit

synth:
	@test -f rtl/pl_top.f || { echo "synth: rtl/pl_top.f does not exist" >&2; exit 1; }
	@mkdir -p $(SYN_BUILD)/pl_top
	@printf '%s\n' "-f rtl/common/ram_macros.f" "-f rtl/pl_top.f" >$(SYN_BUILD)/pl_top/files.f
	@echo "synth: pl_top at the slow corner, reports in $(SYN_BUILD)/pl_top"
	@$(call SYN_RUN,pl_top,$(SYN_BUILD)/pl_top/files.f,syn/pl_top.sdc,$(SYN_BUILD)/pl_top)

# A unit reads the shipped file list once it exists, else every area's list
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>" >&2; exit 1; }
	@mkdir -p $(SYN_BUILD)/$(UNIT)
	@{ echo "-f rtl/common/ram_macros.f"; \
	  if [ -f rtl/pl_top.f ]; then echo "-f rtl/pl_top.f"; \
	  else echo rtl/pl_pkg.sv; \
	    for area in $(SYN_AREAS); do \
	      if [ -f rtl/$$area/files.f ]; then echo "-f rtl/$$area/files.f"; fi; \
	    done; \
	  fi; } >$(SYN_BUILD)/$(UNIT)/files.f
	@echo "synth-unit: $(UNIT) at the slow corner, reports in $(SYN_BUILD)/$(UNIT)"
	@$(call SYN_RUN,$(UNIT),$(SYN_BUILD)/$(UNIT)/files.f,syn/pl_unit.sdc,$(SYN_BUILD)/$(UNIT))
