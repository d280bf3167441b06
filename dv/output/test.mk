# Output area unit tests: egress mux, response mux, echo comparator

OUTPUT_BUILD := build/output
OUTPUT_LISTS := rtl/common/files.f rtl/output/files.f rtl/common/checkers.f rtl/output/checkers.f
OUTPUT_SOURCES := rtl/pl_pkg.sv $(shell cat $(OUTPUT_LISTS)) rtl/output/lint.vlt
OUTPUT_VERILATOR := $(VERILATOR) --timing --assert -timescale 1ns/1ps -Wno-fatal -O2 \
  -j $(VERILATOR_JOBS) rtl/output/lint.vlt rtl/pl_pkg.sv $(foreach f,$(OUTPUT_LISTS),-f $(f))

# Build and run a testbench two-state, then four-state. Arguments: name, top, seed.
define output_test
TESTS += test-output-$(1) test-output-$(1)-4state
.PHONY: test-output-$(1) build-test-output-$(1) test-output-$(1)-4state build-test-output-$(1)-4state

build-test-output-$(1): $(OUTPUT_BUILD)/$(1)/Vtb

$(OUTPUT_BUILD)/$(1)/Vtb: $(OUTPUT_SOURCES) dv/output/$(2).sv $(COVERAGE_DEPS)
	@mkdir -p $$(@D)
	@echo "build: $(2) in $$(@D)"
	@$(OUTPUT_VERILATOR) --binary dv/output/$(2).sv --top-module $(2) $$(call VERILATOR_COVERAGE,$(2)) \
	  -Mdir $$(@D) -o Vtb \
	  >$$(@D)/build.out 2>&1 || { tail -n 20 $$(@D)/build.out; exit 1; }

test-output-$(1): build-test-output-$(1)
	$(OUTPUT_BUILD)/$(1)/Vtb +verilator+seed+$(3)

$(OUTPUT_BUILD)/$(1)-4state/files.f: $(OUTPUT_LISTS) dv/output/$(2).sv
	@mkdir -p $$(@D)
	@echo rtl/pl_pkg.sv >$$@
	@cat $(OUTPUT_LISTS) >>$$@
	@echo dv/output/$(2).sv >>$$@

build-test-output-$(1)-4state: $(OUTPUT_BUILD)/$(1)-4state/files.f
	$$(call SIM4_ELAB_CMD,$$<,$(2))

test-output-$(1)-4state: build-test-output-$(1)-4state
	$$(call SIM4_RUN_CMD,$(OUTPUT_BUILD)/$(1)-4state/files.f,$(2),$(3))
endef

$(eval $(call output_test,egress,pl_egress_tb,1))
$(eval $(call output_test,response,pl_response_tb,2))
$(eval $(call output_test,echo,pl_echo_tb,3))

# Run another test of a testbench built above. Arguments: name, build, top, seed, plusargs.
define output_run
TESTS += test-output-$(1) test-output-$(1)-4state
.PHONY: test-output-$(1) test-output-$(1)-4state

test-output-$(1): build-test-output-$(2)
	$(OUTPUT_BUILD)/$(2)/Vtb +verilator+seed+$(4) $(5)

test-output-$(1)-4state: $(OUTPUT_BUILD)/$(2)-4state/files.f
	$$(call SIM4_RUN_CMD,$(OUTPUT_BUILD)/$(2)-4state/files.f,$(3),$(4)) $(5)
endef

# Ageing across changes of the echo timeout
$(eval $(call output_run,echo-ageing,echo,pl_echo_tb,4,+test=ageing))
TEST_BUILDS += $(OUTPUT_BUILD)/echo/Vtb $(OUTPUT_BUILD)/echo-4state/files.f

# Kill storms with rejects and unwinds stalled, and the hold behind dead entries
$(eval $(call output_run,egress-storm,egress,pl_egress_tb,5,+test=storm))

# A start held behind 7 dead entries in the session served last, with the unwind queue full
$(eval $(call output_run,egress-hold,egress,pl_egress_tb,6,+test=hold))
TEST_BUILDS += $(OUTPUT_BUILD)/egress/Vtb $(OUTPUT_BUILD)/egress-4state/files.f
