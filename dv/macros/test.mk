# RAM wrappers built from macro models

MACROS_BUILD := build/macros
MACROS_TB := dv/macros/pl_ram_macro_two_port.sv dv/macros/pl_ram_macro_one_port.sv \
  dv/macros/pl_ram_macro_tb.sv
MACROS_SOURCES := $(shell cat rtl/common/ram_macros.f dv/macros/models.f) \
  rtl/common/pl_ram_1r1w.sv rtl/common/pl_ram_1rw.sv $(MACROS_TB)

TESTS += test-macros-ram test-macros-ram-4state
.PHONY: test-macros-ram build-test-macros-ram test-macros-ram-4state build-test-macros-ram-4state

# Unknown macro outputs become random values, so a wrapper that reads them fails
build-test-macros-ram: $(MACROS_BUILD)/ram/Vtb

$(MACROS_BUILD)/ram/Vtb: $(MACROS_SOURCES) rtl/common/ram_macros.f dv/macros/models.f $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_ram_macro_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert -timescale 1ns/1ps -Wno-fatal \
	  -j $(VERILATOR_JOBS) +define+PL_RAM_MACROS --x-assign unique --x-initial unique \
	  -f rtl/common/ram_macros.f rtl/common/pl_ram_1r1w.sv rtl/common/pl_ram_1rw.sv \
	  -f dv/macros/models.f $(MACROS_TB) --top-module pl_ram_macro_tb \
  $(call VERILATOR_COVERAGE,pl_ram_macro_tb) -Mdir $(@D) -o Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

test-macros-ram: build-test-macros-ram
	$(MACROS_BUILD)/ram/Vtb +verilator+seed+1 +verilator+rand+reset+2

$(MACROS_BUILD)/ram-4state/files.f: rtl/common/ram_macros.f dv/macros/models.f
	@mkdir -p $(@D)
	@echo "+define+PL_RAM_MACROS" >$@
	@cat rtl/common/ram_macros.f >>$@
	@printf '%s\n' rtl/common/pl_ram_1r1w.sv rtl/common/pl_ram_1rw.sv >>$@
	@cat dv/macros/models.f >>$@
	@printf '%s\n' $(MACROS_TB) >>$@

build-test-macros-ram-4state: $(MACROS_BUILD)/ram-4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_ram_macro_tb)

test-macros-ram-4state: build-test-macros-ram-4state
	$(call SIM4_RUN_CMD,$(MACROS_BUILD)/ram-4state/files.f,pl_ram_macro_tb,1)
