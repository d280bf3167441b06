# Admission arbiter unit tests

ARBITER_BUILD := build/arbiter
ARBITER_TB := dv/arbiter/pl_arbiter_tb.sv dv/arbiter/pl_arbiter_tests.svh
ARBITER_SOURCES := rtl/pl_pkg.sv $(shell cat rtl/common/files.f rtl/ingress/files.f \
  rtl/ingress/checkers.f 2>/dev/null)

TESTS += test-arbiter-directed test-arbiter-splits test-arbiter-random test-arbiter-fairness
TEST_BUILDS += build-arbiter

.PHONY: build-arbiter
.PHONY: $(foreach t,directed splits random fairness,test-arbiter-$(t) build-test-arbiter-$(t))

build-arbiter: $(ARBITER_BUILD)/Vtb

$(ARBITER_BUILD)/Vtb: $(ARBITER_SOURCES) $(ARBITER_TB) rtl/common/lint.vlt rtl/ingress/lint.vlt \
  $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_arbiter testbench in $(@D)"
	@$(VERILATOR) --binary --timing --assert -timescale 1ns/1ps -Wno-fatal -O2 \
	  -j $(VERILATOR_JOBS) rtl/common/lint.vlt rtl/ingress/lint.vlt rtl/pl_pkg.sv \
	  -f rtl/common/files.f -f rtl/ingress/files.f -f rtl/ingress/checkers.f \
	  +incdir+dv/arbiter dv/arbiter/pl_arbiter_tb.sv --top-module pl_arbiter_tb \
	  $(call VERILATOR_COVERAGE,pl_arbiter_tb) \
	  -Mdir $(@D) -o Vtb >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

build-test-arbiter-directed build-test-arbiter-splits: build-arbiter
build-test-arbiter-random build-test-arbiter-fairness: build-arbiter

# Latency, ties, stale copies, virtual time, credits, cancel tokens and depth, tag wrap,
# priority cancels
test-arbiter-directed: build-test-arbiter-directed
	$(ARBITER_BUILD)/Vtb +test=directed +seed=1

# Every split of 16 requests across the 4 sessions
test-arbiter-splits: build-test-arbiter-splits
	$(ARBITER_BUILD)/Vtb +test=splits +seed=2

# Random traffic, alternating exact grant checks and rule checks, on three seeds
test-arbiter-random: build-test-arbiter-random
	$(ARBITER_BUILD)/Vtb +test=random +seed=3 +rounds=6
	$(ARBITER_BUILD)/Vtb +test=random +seed=4 +rounds=6
	$(ARBITER_BUILD)/Vtb +test=random +seed=5 +rounds=6

# Shares of every 4,096-message window at weights 1 to 8
test-arbiter-fairness: build-test-arbiter-fairness
	$(ARBITER_BUILD)/Vtb +test=fairness +seed=6
