# Exposure and shared lane state tests

EXPOSURE_BUILD := build/exposure
EXPOSURE_TB := dv/exposure/pl_exposure_tb.sv dv/exposure/pl_exposure_tests.svh \
  dv/exposure/pl_exposure_ecc_tests.svh
EXPOSURE_SOURCES := rtl/pl_pkg.sv $(shell cat rtl/common/files.f rtl/lane/files.f \
  rtl/lane/checkers.f 2>/dev/null)
EXPOSURE_TESTS := directed lanes random random-fixed-limits random-paired random-paired-tight \
  ecc random-ecc

TESTS += $(addprefix test-exposure-,$(EXPOSURE_TESTS))
TEST_BUILDS += build-exposure

.PHONY: build-exposure
.PHONY: $(foreach t,$(EXPOSURE_TESTS),test-exposure-$(t) build-test-exposure-$(t))

build-exposure: $(EXPOSURE_BUILD)/Vtb

$(EXPOSURE_BUILD)/Vtb: $(EXPOSURE_SOURCES) $(EXPOSURE_TB) rtl/common/lint.vlt rtl/lane/lint.vlt \
  $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: exposure and shared lane state testbench in $(@D)"
	@$(VERILATOR) --binary --timing --assert -timescale 1ns/1ps -Wno-fatal -O2 \
	  -j $(VERILATOR_JOBS) rtl/common/lint.vlt rtl/lane/lint.vlt rtl/pl_pkg.sv \
	  -f rtl/common/files.f -f rtl/lane/files.f -f rtl/lane/checkers.f \
	  +incdir+dv/exposure dv/exposure/pl_exposure_tb.sv --top-module pl_exposure_tb \
	  $(call VERILATOR_COVERAGE,pl_exposure_tb) \
	  -Mdir $(@D) -o Vtb >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

$(foreach t,$(EXPOSURE_TESTS),build-test-exposure-$(t)): build-exposure

# Reads, forwarding pairs and runs, limits, replaces, fills and limit changes, one
# request a cycle in the lane of its slot
test-exposure-directed: build-test-exposure-directed
	$(EXPOSURE_BUILD)/Vtb +test=directed +seed=1

# One account on slots of both lanes at distances 1 to 6, and rate buckets taken in one
# lane and checked in the other
test-exposure-lanes: build-test-exposure-lanes
	$(EXPOSURE_BUILD)/Vtb +test=lanes +seed=1

# Random requests on a few slots and accounts, with account limits changing under traffic
test-exposure-random: build-test-exposure-random
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=2 +requests=30000
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=3 +requests=30000

# The same with the account limits fixed after the start
test-exposure-random-fixed-limits: build-test-exposure-random-fixed-limits
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=4 +requests=40000 +static_limits
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=5 +requests=40000 +static_limits

# Two requests a cycle wherever the pairing rule allows, on three accounts and three ports
test-exposure-random-paired: build-test-exposure-random-paired
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=6 +requests=40000 +pairs=70
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=7 +requests=40000 +pairs=70 +static_limits

# The same with scarce rate tokens, so that rate rejects follow takes in either lane
test-exposure-random-paired-tight: build-test-exposure-random-paired-tight
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=8 +requests=40000 +pairs=70 +tight_buckets
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=9 +requests=40000 +pairs=70 +tight_buckets \
	  +static_limits

# Single and double flips planted through the injection port in every field, met by every
# operation kind and through every forwarding distance, injection timing and repairs
test-exposure-ecc: build-test-exposure-ecc
	$(EXPOSURE_BUILD)/Vtb +test=ecc +seed=1

# Random traffic with injected flips and repairs, one request a cycle and paired
test-exposure-random-ecc: build-test-exposure-random-ecc
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=10 +requests=30000 +inject=4
	$(EXPOSURE_BUILD)/Vtb +test=random +seed=11 +requests=30000 +pairs=70 +inject=4

# The directed and random slot ECC tests in four-state simulation, where an unknown value
# from a register without reset would reach a status, a done pulse or a RAM write
TESTS += test-exposure-ecc-4state
.PHONY: test-exposure-ecc-4state build-test-exposure-ecc-4state

$(EXPOSURE_BUILD)/4state/files.f: rtl/pl_pkg.sv rtl/common/files.f rtl/lane/files.f \
  rtl/lane/checkers.f
	@mkdir -p $(@D)
	@{ echo rtl/pl_pkg.sv; cat rtl/common/files.f rtl/lane/files.f rtl/lane/checkers.f; \
	  echo +incdir+dv/exposure; echo dv/exposure/pl_exposure_tb.sv; } >$@

build-test-exposure-ecc-4state: $(EXPOSURE_BUILD)/4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_exposure_tb)

test-exposure-ecc-4state: build-test-exposure-ecc-4state
	$(call SIM4_RUN_CMD,$(EXPOSURE_BUILD)/4state/files.f,pl_exposure_tb,1) +test=ecc +seed=1
	$(call SIM4_RUN_CMD,$(EXPOSURE_BUILD)/4state/files.f,pl_exposure_tb,1) +test=random +seed=12 \
	  +requests=10000 +pairs=70 +inject=4
