# Pair sequencer unit tests

SEQUENCER_BUILD := build/sequencer
SEQUENCER_TB := dv/sequencer/pl_pair_sequencer_tb.sv
SEQUENCER_SOURCES := rtl/pl_pkg.sv rtl/lane/pl_lane_pkg.sv rtl/lane/pl_scrubber.sv \
  rtl/lane/pl_pair_sequencer.sv rtl/lane/checkers/pl_pair_sequencer_checker.sv \
  rtl/lane/checkers/pl_pair_sequencer_binds.sv dv/sequencer/pl_scrub_model_pkg.sv \
  $(SEQUENCER_TB)

SEQUENCER_TESTS := test-pair-sequencer-random test-pair-sequencer-conflict \
  test-pair-sequencer-tables test-pair-sequencer-walk test-pair-sequencer-scrub \
  test-pair-sequencer-scrub-load test-pair-sequencer-scrub-pass
TESTS += $(SEQUENCER_TESTS) test-pair-sequencer-scrub-full
TEST_BUILDS += $(SEQUENCER_BUILD)/Vtb $(SEQUENCER_BUILD)/full/Vtb
.PHONY: $(SEQUENCER_TESTS) $(addprefix build-,$(SEQUENCER_TESTS))
.PHONY: test-pair-sequencer-scrub-full build-test-pair-sequencer-scrub-full

$(addprefix build-,$(SEQUENCER_TESTS)): $(SEQUENCER_BUILD)/Vtb
build-test-pair-sequencer-scrub-full: $(SEQUENCER_BUILD)/full/Vtb

# The testbench's own table sizes give a short scrub pass of 28 reads with 20 slot words.
# The full build has the sizes of the package.
SEQUENCER_BUILD_CMD = mkdir -p $(@D); echo "build: pl_pair_sequencer_tb in $(@D)"; \
  $(VERILATOR) --binary --timing --assert -timescale 1ns/1ps -Wno-fatal -O2 \
  -j $(VERILATOR_JOBS) rtl/common/lint.vlt rtl/lane/lint.vlt $(SEQUENCER_SOURCES) \
  --top-module pl_pair_sequencer_tb $(1) $(call VERILATOR_COVERAGE,pl_pair_sequencer_tb) \
  -Mdir $(@D) -o Vtb >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

$(SEQUENCER_BUILD)/Vtb: $(SEQUENCER_SOURCES) rtl/common/lint.vlt rtl/lane/lint.vlt $(COVERAGE_DEPS)
	@$(call SEQUENCER_BUILD_CMD,)

$(SEQUENCER_BUILD)/full/Vtb: $(SEQUENCER_SOURCES) rtl/common/lint.vlt rtl/lane/lint.vlt $(COVERAGE_DEPS)
	@$(call SEQUENCER_BUILD_CMD,-GSLOT_DEPTH=8192 -GHANDLE_DEPTH=16384)

SEQUENCER_RUN := +verilator+rand+reset+2

# Every source at moderate rates, with resets under traffic
test-pair-sequencer-random: build-test-pair-sequencer-random
	$(SEQUENCER_BUILD)/Vtb +test=random +seed=1 +cycles=100000 +resets=4 $(SEQUENCER_RUN) +verilator+seed+1
	$(SEQUENCER_BUILD)/Vtb +test=random +seed=2 +cycles=100000 +resets=4 +handles=64 +symbols=16 \
	  +same_slot=70 $(SEQUENCER_RUN) +verilator+seed+2

# Two ports, two accounts and four symbols, so that most pairs clash
test-pair-sequencer-conflict: build-test-pair-sequencer-conflict
	$(SEQUENCER_BUILD)/Vtb +test=conflict +seed=3 +cycles=60000 +resets=2 +ports=2 +accounts=2 \
	  +symbols=4 +handles=8 +messages=70 +unwinds=6 +smp=80 $(SEQUENCER_RUN) +verilator+seed+3

# Table commands, reports and records at high rates, for the wait bounds
test-pair-sequencer-tables: build-test-pair-sequencer-tables
	$(SEQUENCER_BUILD)/Vtb +test=tables +seed=4 +cycles=60000 +resets=2 +tables=60 +reports=45 \
	  +dc=40 +dc_stall=5 +handles=6 $(SEQUENCER_RUN) +verilator+seed+4

# Kill traffic: walks and bursts of unwinds beside records and reports
test-pair-sequencer-walk: build-test-pair-sequencer-walk
	$(SEQUENCER_BUILD)/Vtb +test=walk +seed=5 +cycles=60000 +resets=2 +walks=5 +unwinds=10 \
	  +messages=25 $(SEQUENCER_RUN) +verilator+seed+5

# Scrub reads beside every other source, with the interval rewritten now and then (0 included)
# and handles that meet the scrubbed entries
test-pair-sequencer-scrub: build-test-pair-sequencer-scrub
	$(SEQUENCER_BUILD)/Vtb +test=scrub +seed=7 +cycles=100000 +resets=3 +handles=56 +tables=15 \
	  +walks=3 +unwinds=5 +scrub_interval=3 +scrub_change=4 +fresh=3 $(SEQUENCER_RUN) +verilator+seed+7

# Every queue full in both lanes, with records and reports at high rates, so that scrub reads
# go only once urgent
test-pair-sequencer-scrub-load: build-test-pair-sequencer-scrub-load
	$(SEQUENCER_BUILD)/Vtb +test=scrub_load +seed=8 +cycles=100000 +resets=2 +messages=100 \
	  +dc=60 +dc_stall=0 +reports=60 +tables=8 +handles=56 +scrub_interval=17 \
	  $(SEQUENCER_RUN) +verilator+seed+8

# Passes at an interval of 256 under moderate traffic, timed against the pass bound
test-pair-sequencer-scrub-pass: build-test-pair-sequencer-scrub-pass
	$(SEQUENCER_BUILD)/Vtb +test=scrub_pass +seed=9 +cycles=150000 +handles=56 +messages=60 \
	  +scrub_interval=256 $(SEQUENCER_RUN) +verilator+seed+9

# Two passes at the full table sizes, so that the slot word wraps inside the pass
test-pair-sequencer-scrub-full: build-test-pair-sequencer-scrub-full
	$(SEQUENCER_BUILD)/full/Vtb +test=scrub_full +seed=10 +cycles=40000 +messages=5 +dc=5 \
	  +tables=2 +reports=2 +scrub_interval=1 +fresh=30 $(SEQUENCER_RUN) +verilator+seed+10

# Random traffic in four states
TESTS += test-pair-sequencer-4state
.PHONY: test-pair-sequencer-4state build-test-pair-sequencer-4state

$(SEQUENCER_BUILD)/4state/files.f: dv/sequencer/test.mk
	@mkdir -p $(@D)
	@printf '%s\n' $(SEQUENCER_SOURCES) >$@

build-test-pair-sequencer-4state: $(SEQUENCER_BUILD)/4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_pair_sequencer_tb)

test-pair-sequencer-4state: build-test-pair-sequencer-4state
	$(call SIM4_RUN_CMD,$(SEQUENCER_BUILD)/4state/files.f,pl_pair_sequencer_tb,6) +test=random \
	  +seed=6 +cycles=20000 +resets=2 +scrub_interval=5 +scrub_change=2
