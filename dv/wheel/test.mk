# Ack-deadline wheel tests

WHEEL_BUILD := build/wheel
WHEEL_TB := dv/wheel/pl_ack_wheel_model.sv dv/wheel/pl_ack_wheel_tb.sv
WHEEL_SOURCES := rtl/pl_pkg.sv rtl/common/pl_ram_1r1w.sv rtl/lane/pl_ack_wheel_ram.sv \
  rtl/lane/pl_ack_wheel_start_queue.sv rtl/lane/pl_ack_wheel_lap.sv \
  rtl/lane/pl_ack_wheel_engine.sv rtl/lane/pl_ack_wheel.sv \
  rtl/lane/checkers/pl_ack_wheel_checker.sv rtl/lane/checkers/pl_ack_wheel_binds.sv $(WHEEL_TB)

# Build the testbench at one size. Arguments: name, parameter overrides.
define wheel_build
$(WHEEL_BUILD)/$(1)/Vtb: $(WHEEL_SOURCES) $(COVERAGE_DEPS)
	@mkdir -p $$(@D)
	@echo "build: pl_ack_wheel_tb ($(1)) in $$(@D)"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -O2 -j $(VERILATOR_JOBS) $(2) \
	  $(WHEEL_SOURCES) --top-module pl_ack_wheel_tb $$(call VERILATOR_COVERAGE,pl_ack_wheel_tb) \
	  -Mdir $$(@D) -o Vtb \
	  >$$(@D)/build.out 2>&1 || { tail -n 20 $$(@D)/build.out; exit 1; }
endef

# A small wheel of 16 buckets of 128 cycles laps often; the full wheel runs as built
$(eval $(call wheel_build,small,-GHANDLE_DEPTH=64 -GBUCKET_W=4 -GTICK_W=7))
$(eval $(call wheel_build,full,-GHANDLE_DEPTH=256 -GBUCKET_W=10 -GTICK_W=8))

TESTS += test-wheel-small test-wheel-full test-wheel-long test-wheel-behind test-wheel-laps
TEST_BUILDS += $(WHEEL_BUILD)/small/Vtb $(WHEEL_BUILD)/full/Vtb
.PHONY: test-wheel-small test-wheel-full test-wheel-long test-wheel-behind
.PHONY: build-test-wheel-small build-test-wheel-full build-test-wheel-long
.PHONY: build-test-wheel-behind test-wheel-laps build-test-wheel-laps

build-test-wheel-small: $(WHEEL_BUILD)/small/Vtb
build-test-wheel-full: $(WHEEL_BUILD)/full/Vtb
build-test-wheel-long: $(WHEEL_BUILD)/full/Vtb
build-test-wheel-behind: $(WHEEL_BUILD)/small/Vtb $(WHEEL_BUILD)/full/Vtb
build-test-wheel-laps: $(WHEEL_BUILD)/small/Vtb

# Two seeds on the small wheel, one long run on the full one
test-wheel-small: build-test-wheel-small
	$(WHEEL_BUILD)/small/Vtb +seed=1 +cycles=400000 +verilator+rand+reset+2 +verilator+seed+1
	$(WHEEL_BUILD)/small/Vtb +seed=2 +cycles=400000 +verilator+rand+reset+2 +verilator+seed+2

test-wheel-full: build-test-wheel-full
	$(WHEEL_BUILD)/full/Vtb +seed=3 +cycles=4000000 +verilator+rand+reset+2 +verilator+seed+3

# Timeouts of 300,000 and 600,000 cycles on the full wheel, passed over once or twice
test-wheel-long: build-test-wheel-long
	$(WHEEL_BUILD)/full/Vtb +long +seed=4 +verilator+rand+reset+2 +verilator+seed+4

# Starts due at or before the walk position, on both wheels
test-wheel-behind: build-test-wheel-behind
	$(WHEEL_BUILD)/small/Vtb +behind +seed=5 +verilator+rand+reset+2 +verilator+seed+5
	$(WHEEL_BUILD)/full/Vtb +behind +seed=6 +verilator+rand+reset+2 +verilator+seed+6

# Bucket laps on the small wheel: the two faults of the design review, a bucket of due and
# later timers, links beside a load and an end, and the largest ACK_TIMEOUT
test-wheel-laps: build-test-wheel-laps
	$(WHEEL_BUILD)/small/Vtb +laps +seed=8 +verilator+rand+reset+2 +verilator+seed+8

# The two wheels of the lanes, each holding its own lane's handles
WHEEL_PAIR_TB := dv/wheel/pl_ack_wheel_pair_tb.sv
WHEEL_PAIR_SOURCES := $(filter-out $(WHEEL_TB),$(WHEEL_SOURCES)) rtl/lane/pl_ack_wheel_pair.sv \
  $(WHEEL_PAIR_TB)

$(WHEEL_BUILD)/pair/Vtb: $(WHEEL_PAIR_SOURCES) $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_ack_wheel_pair_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -O2 -j $(VERILATOR_JOBS) \
	  $(WHEEL_PAIR_SOURCES) --top-module pl_ack_wheel_pair_tb \
	  $(call VERILATOR_COVERAGE,pl_ack_wheel_pair_tb) -Mdir $(@D) -o Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

TESTS += test-wheel-pair
TEST_BUILDS += $(WHEEL_BUILD)/pair/Vtb
.PHONY: test-wheel-pair build-test-wheel-pair

build-test-wheel-pair: $(WHEEL_BUILD)/pair/Vtb

test-wheel-pair: build-test-wheel-pair
	$(WHEEL_BUILD)/pair/Vtb +seed=7 +cycles=200000 +verilator+rand+reset+2 +verilator+seed+7
