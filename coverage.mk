# Coverage of the RTL from the test runs

COVERAGE ?= 1
COVERAGE_DIR := build/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_HOOK := scripts/coverage/pl_coverage_dump.sv scripts/coverage/pl_coverage_dump.cpp
COVERAGE_EXCLUSIONS := scripts/coverage/exclusions.txt
COVERAGE_TARGET := 90

# Record the mode, so that switching it rebuilds every testbench
COVERAGE_MODE := build/coverage-mode
$(shell mkdir -p build && { [ "$$(cat $(COVERAGE_MODE) 2>/dev/null)" = "$(COVERAGE)" ] || \
  echo "$(COVERAGE)" >$(COVERAGE_MODE); })
COVERAGE_DEPS := $(COVERAGE_HOOK) $(COVERAGE_MODE)

# Verilator options that count lines, branches and cover properties, and bind the data
# hook into the testbench top given as the argument. COVERAGE=0 leaves them out.
ifeq ($(COVERAGE),1)
VERILATOR_COVERAGE = --coverage-line --coverage-user +define+PL_COVERAGE_TOP=$(1) $(COVERAGE_HOOK)
else
VERILATOR_COVERAGE =
endif

# Four-state runs and proofs use other tools, so Verilator counts none of their runs.
# A test.mk can add the names of other tests that run no instrumented build.
COVERAGE_SKIP := %-4state test-control-formal-%
COVERAGE_TESTS = $(filter-out $(COVERAGE_SKIP),$(TESTS))

.PHONY: coverage

# Merge and check the counts of the last make test, which must have run every test
coverage: $(if $(filter ci test,$(or $(MAKECMDGOALS),ci)),test)
	@COVERAGE_DIR=$(COVERAGE_DIR) COVERAGE_DATA=$(COVERAGE_DATA) COVERAGE_TARGET=$(COVERAGE_TARGET) \
	  COVERAGE_EXCLUSIONS=$(COVERAGE_EXCLUSIONS) COVERAGE_TOOL=$(VERILATOR_COVERAGE_TOOL) \
	  scripts/coverage/report.sh $(COVERAGE_TESTS)
