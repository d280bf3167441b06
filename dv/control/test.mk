# Control unit tests: kill controller, register file, watchdogs, statistics

CONTROL_BUILD := build/control
CONTROL_TB := dv/control/pl_control_tb.sv
CONTROL_INCLUDES := dv/control/pl_control_mem_tests.svh
CONTROL_SOURCES := rtl/pl_pkg.sv $(shell cat rtl/common/files.f rtl/control/files.f \
  rtl/common/checkers.f rtl/control/checkers.f) +incdir+dv/control $(CONTROL_TB)

TESTS += test-control-seed1 test-control-seed2 test-control-4state
.PHONY: build-test-control-seed1 build-test-control-seed2 build-test-control-4state
.PHONY: test-control-seed1 test-control-seed2 test-control-4state

$(CONTROL_BUILD)/files.f: $(filter-out +incdir+%,$(CONTROL_SOURCES)) $(CONTROL_INCLUDES) \
  rtl/control/files.f rtl/control/checkers.f
	@mkdir -p $(@D)
	@printf '%s\n' $(CONTROL_SOURCES) >$@

# Two-state build with random start values, so the ring RAM starts with junk
$(CONTROL_BUILD)/Vtb: $(CONTROL_BUILD)/files.f rtl/control/lint.vlt $(COVERAGE_DEPS)
	@echo "build: pl_control_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -timescale 1ns/1ps -Wno-fatal -j $(VERILATOR_JOBS) rtl/common/lint.vlt rtl/control/lint.vlt \
	  -f $< --top-module pl_control_tb $(call VERILATOR_COVERAGE,pl_control_tb) -Mdir $(@D)/obj -o ../Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

TEST_BUILDS += $(CONTROL_BUILD)/Vtb $(CONTROL_BUILD)/kill/Vtb

build-test-control-seed1 build-test-control-seed2: $(CONTROL_BUILD)/Vtb

test-control-seed1: build-test-control-seed1
	$(CONTROL_BUILD)/Vtb +seed=1 +verilator+seed+1 +verilator+rand+reset+2

test-control-seed2: build-test-control-seed2
	$(CONTROL_BUILD)/Vtb +seed=2 +verilator+seed+2 +verilator+rand+reset+2

build-test-control-4state: $(CONTROL_BUILD)/files.f
	$(call SIM4_ELAB_CMD,$<,pl_control_tb)

test-control-4state: build-test-control-4state
	$(call SIM4_RUN_CMD,$(CONTROL_BUILD)/files.f,pl_control_tb,1)

# Kill controller alone: random causes, keys and arms against a cycle-accurate model
KILL_TB := dv/control/pl_kill_tb.sv
KILL_SOURCES := $(filter-out $(CONTROL_TB),$(CONTROL_SOURCES)) $(KILL_TB)
KILL_SEEDS := 1 2 3

TESTS += $(foreach s,$(KILL_SEEDS),test-control-kill-seed$(s)) test-control-kill-4state
.PHONY: $(foreach s,$(KILL_SEEDS),test-control-kill-seed$(s) build-test-control-kill-seed$(s))
.PHONY: test-control-kill-4state build-test-control-kill-4state

$(CONTROL_BUILD)/kill/files.f: $(filter-out +incdir+%,$(KILL_SOURCES)) rtl/control/files.f \
  rtl/control/checkers.f
	@mkdir -p $(@D)
	@printf '%s\n' $(KILL_SOURCES) >$@

$(CONTROL_BUILD)/kill/Vtb: $(CONTROL_BUILD)/kill/files.f rtl/control/lint.vlt $(COVERAGE_DEPS)
	@echo "build: pl_kill_tb in $(@D)"
	@$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -timescale 1ns/1ps -Wno-fatal -j $(VERILATOR_JOBS) rtl/common/lint.vlt rtl/control/lint.vlt \
	  -f $< --top-module pl_kill_tb $(call VERILATOR_COVERAGE,pl_kill_tb) -Mdir $(@D)/obj -o ../Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

define control_kill_test
build-test-control-kill-seed$(1): $(CONTROL_BUILD)/kill/Vtb

test-control-kill-seed$(1): build-test-control-kill-seed$(1)
	$(CONTROL_BUILD)/kill/Vtb +seed=$(1) +verilator+seed+$(1) +verilator+rand+reset+2
endef

$(foreach s,$(KILL_SEEDS),$(eval $(call control_kill_test,$(s))))

build-test-control-kill-4state: $(CONTROL_BUILD)/kill/files.f
	$(call SIM4_ELAB_CMD,$<,pl_kill_tb)

test-control-kill-4state: build-test-control-kill-4state
	$(call SIM4_RUN_CMD,$(CONTROL_BUILD)/kill/files.f,pl_kill_tb,4)

# Two-key reset machine, proved by induction
TESTS += test-control-formal-reset
.PHONY: test-control-formal-reset build-test-control-formal-reset

build-test-control-formal-reset:
	@command -v sby >/dev/null || { echo "build: sby not found"; exit 1; }

test-control-formal-reset: build-test-control-formal-reset
	@mkdir -p $(CONTROL_BUILD)
	@echo "formal: pl_kill_reset properties by k-induction"
	@sby -f -d $(CONTROL_BUILD)/formal-reset dv/control/formal/pl_kill_reset.sby \
	  >$(CONTROL_BUILD)/formal-reset.log 2>&1; status=$$?; \
	  tail -n 3 $(CONTROL_BUILD)/formal-reset.log; exit $$status
