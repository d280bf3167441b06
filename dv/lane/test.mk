# Lane tests

LANE_BUILD := build/lane-tests
LANE_TB := dv/lane/pl_lane_tb.sv

LANE_TESTS := test-lane-random test-lane-full test-lane-deadline-discard test-lane-readback-allocating \
  test-lane-deadline-reuse
TESTS += $(LANE_TESTS)
.PHONY: $(LANE_TESTS) $(addprefix build-,$(LANE_TESTS))

TEST_BUILDS += $(LANE_BUILD)/Vtb

$(addprefix build-,$(LANE_TESTS)): $(LANE_BUILD)/Vtb

$(LANE_BUILD)/Vtb: rtl/pl_pkg.sv $(shell cat rtl/common/files.f rtl/lane/files.f rtl/lane/checkers.f) \
  rtl/common/checkers/pl_axis_checker.sv $(LANE_TB) $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_lane_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(VERILATOR_JOBS) rtl/pl_pkg.sv \
	  -f rtl/common/files.f -f rtl/lane/files.f rtl/common/checkers/pl_axis_checker.sv \
	  -f rtl/lane/checkers.f $(LANE_TB) --top-module pl_lane_tb $(call VERILATOR_COVERAGE,pl_lane_tb) \
	  -Mdir $(@D) -o Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

# Random traffic, two seeds
test-lane-random: build-test-lane-random
	$(LANE_BUILD)/Vtb +seed=1 +cycles=100000 +verilator+rand+reset+2 +verilator+seed+1
	$(LANE_BUILD)/Vtb +seed=2 +cycles=100000 +verilator+rand+reset+2 +verilator+seed+2

# Handle table filled: quota and limits opened, slow exchange
test-lane-full: build-test-lane-full
	$(LANE_BUILD)/Vtb +seed=3 +cycles=150000 +full +verilator+rand+reset+2 +verilator+seed+3

# Missed-deadline reports of timers that a drop-copy record has just answered
test-lane-deadline-discard: build-test-lane-deadline-discard
	$(LANE_BUILD)/Vtb +seed=5 +cycles=60000 +reports +verilator+rand+reset+2 +verilator+seed+5

# The same, reading back also the entries of handles the answer freed, which new orders soon take again
test-lane-readback-allocating: build-test-lane-readback-allocating
	$(LANE_BUILD)/Vtb +seed=5 +cycles=60000 +reports +readback-freed +verilator+rand+reset+2 +verilator+seed+5

# Reports of answered timers offered 1 cycle before to 2 cycles after the record's decision,
# whose handle a new order takes again as soon as the free list gives it out
test-lane-deadline-reuse: build-test-lane-deadline-reuse
	$(LANE_BUILD)/Vtb +seed=9 +cycles=4000 +reuse +verilator+rand+reset+2 +verilator+seed+9

# The same test in four states, where values the lane never wrote stay unknown
TESTS += test-lane-random-4state
.PHONY: test-lane-random-4state build-test-lane-random-4state

$(LANE_BUILD)/4state/files.f: rtl/pl_pkg.sv rtl/common/files.f rtl/lane/files.f rtl/lane/checkers.f
	@mkdir -p $(@D)
	@{ echo rtl/pl_pkg.sv; cat rtl/common/files.f rtl/lane/files.f; \
	  echo rtl/common/checkers/pl_axis_checker.sv; cat rtl/lane/checkers.f; \
	  echo $(LANE_TB); } >$@

build-test-lane-random-4state: $(LANE_BUILD)/4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_lane_tb)

test-lane-random-4state: build-test-lane-random-4state
	$(call SIM4_RUN_CMD,$(LANE_BUILD)/4state/files.f,pl_lane_tb,1) +seed=4 +cycles=60000

# Order table reads and releases arriving 2 cycles before to 6 cycles after the new order that takes their handle
TESTS += test-lane-gap-cases test-lane-gap-flood test-lane-gap-flood-dropcopy
.PHONY: test-lane-gap-cases test-lane-gap-flood test-lane-gap-flood-dropcopy
build-test-lane-gap-cases build-test-lane-gap-flood build-test-lane-gap-flood-dropcopy: $(LANE_BUILD)/Vtb

test-lane-gap-cases: build-test-lane-gap-cases
	$(LANE_BUILD)/Vtb +seed=6 +cycles=4000 +gap-cases +verilator+rand+reset+2 +verilator+seed+6

# Every admission queue full of new orders, order table polls every 50 cycles from one or both ports
test-lane-gap-flood: build-test-lane-gap-flood
	$(LANE_BUILD)/Vtb +seed=7 +cycles=20000 +gap-flood +verilator+rand+reset+2 +verilator+seed+7

# The same, with 25 back-to-back records on every fourth polled order
test-lane-gap-flood-dropcopy: build-test-lane-gap-flood-dropcopy
	$(LANE_BUILD)/Vtb +seed=8 +cycles=20000 +gap-flood-dropcopy +verilator+rand+reset+2 +verilator+seed+8

# Memory protection: directed errors planted through the injection port, and random single
# flips in live entries and free-list words, which must leave every output unchanged
LANE_ECC_TB := dv/lane/pl_lane_ecc_tb.sv
TESTS += test-lane-ecc test-lane-ecc-4state test-lane-flips
.PHONY: test-lane-ecc test-lane-ecc-4state test-lane-flips build-test-lane-ecc \
  build-test-lane-ecc-4state build-test-lane-flips
TEST_BUILDS += $(LANE_BUILD)/ecc/Vtb

build-test-lane-ecc: $(LANE_BUILD)/ecc/Vtb
build-test-lane-flips: $(LANE_BUILD)/Vtb

$(LANE_BUILD)/ecc/Vtb: rtl/pl_pkg.sv $(shell cat rtl/common/files.f rtl/lane/files.f rtl/lane/checkers.f) \
  rtl/common/checkers/pl_axis_checker.sv $(LANE_ECC_TB) $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_lane_ecc_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(VERILATOR_JOBS) rtl/pl_pkg.sv \
	  -f rtl/common/files.f -f rtl/lane/files.f rtl/common/checkers/pl_axis_checker.sv \
	  -f rtl/lane/checkers.f $(LANE_ECC_TB) --top-module pl_lane_ecc_tb \
	  $(call VERILATOR_COVERAGE,pl_lane_ecc_tb) -Mdir $(@D) -o Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

test-lane-ecc: build-test-lane-ecc
	$(LANE_BUILD)/ecc/Vtb +verilator+rand+reset+2 +verilator+seed+1

$(LANE_BUILD)/ecc-4state/files.f: rtl/pl_pkg.sv rtl/common/files.f rtl/lane/files.f rtl/lane/checkers.f
	@mkdir -p $(@D)
	@{ echo rtl/pl_pkg.sv; cat rtl/common/files.f rtl/lane/files.f; \
	  echo rtl/common/checkers/pl_axis_checker.sv; cat rtl/lane/checkers.f; \
	  echo $(LANE_ECC_TB); } >$@

build-test-lane-ecc-4state: $(LANE_BUILD)/ecc-4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_lane_ecc_tb)

test-lane-ecc-4state: build-test-lane-ecc-4state
	$(call SIM4_RUN_CMD,$(LANE_BUILD)/ecc-4state/files.f,pl_lane_ecc_tb,1)

test-lane-flips: build-test-lane-flips
	$(LANE_BUILD)/Vtb +seed=11 +cycles=100000 +flips +verilator+rand+reset+2 +verilator+seed+11
	$(LANE_BUILD)/Vtb +seed=12 +cycles=150000 +full +flips +verilator+rand+reset+2 +verilator+seed+12

# Scrub reads every 4 cycles beside random traffic and single flips
TESTS += test-lane-scrub
.PHONY: test-lane-scrub build-test-lane-scrub
build-test-lane-scrub: $(LANE_BUILD)/Vtb

test-lane-scrub: build-test-lane-scrub
	$(LANE_BUILD)/Vtb +seed=13 +cycles=100000 +scrub=4 +flips +verilator+rand+reset+2 +verilator+seed+13

# Further cancels over expired ones: answers in both orders, the third place, unwinds from three,
# two and zero, the walk over strategy and gate cancels, releases, and refused repairs
TESTS += test-lane-cancels
.PHONY: test-lane-cancels build-test-lane-cancels
build-test-lane-cancels: $(LANE_BUILD)/Vtb

test-lane-cancels: build-test-lane-cancels
	$(LANE_BUILD)/Vtb +seed=14 +cycles=5000 +cancels +verilator+rand+reset+2 +verilator+seed+14
