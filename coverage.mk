# Line and branch coverage of the RTL

COVERAGE_DIR := build/coverage
COVERAGE_VERILATOR := $(VERILATOR) --coverage-line
COVERAGE_HARNESS := $(COVERAGE_DIR)/top/Vpl_top_tb
COVERAGE_HOOK := scripts/coverage/pl_coverage_dump.sv scripts/coverage/pl_coverage_dump.cpp
COVERAGE_EXCLUSIONS := scripts/coverage/exclusions.txt
COVERAGE_TOP_JOBS ?= 4

# Unit build folders moved under COVERAGE_DIR, so that the unit recipes build and run copies
COVERAGE_MAKE_VARS := ARBITER_BUILD=$(COVERAGE_DIR)/arbiter COMMON_BUILD=$(COVERAGE_DIR)/common \
  CONTROL_BUILD=$(COVERAGE_DIR)/control EXPOSURE_BUILD=$(COVERAGE_DIR)/exposure \
  LANE_BUILD=$(COVERAGE_DIR)/lane MACROS_BUILD=$(COVERAGE_DIR)/macros \
  OUTPUT_BUILD=$(COVERAGE_DIR)/output WHEEL_BUILD=$(COVERAGE_DIR)/wheel \
  TOP_HARNESS=$(COVERAGE_HARNESS)

# Four-state runs and proofs use other tools, so Verilator cannot count them
COVERAGE_TESTS := $(filter-out %-4state test-control-formal-%,$(TESTS))
COVERAGE_UNIT_BUILDS := $(addprefix build-,$(filter-out test-top-% test-common-crc,$(COVERAGE_TESTS)))

.PHONY: coverage coverage-build coverage-build-units coverage-build-crc

coverage:
	@echo "coverage: building in $(COVERAGE_DIR)"
	@$(MAKE) --no-print-directory -j $(JOBS) coverage-build
	@JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) COVERAGE_DIR=$(COVERAGE_DIR) \
	  COVERAGE_MAKE_VARS="$(COVERAGE_MAKE_VARS)" COVERAGE_EXCLUSIONS=$(COVERAGE_EXCLUSIONS) \
	  scripts/coverage/run.sh $(COVERAGE_TESTS)

coverage-build: coverage-build-units coverage-build-crc $(COVERAGE_HARNESS)

coverage-build-units:
	@$(MAKE) -s --no-print-directory $(COVERAGE_MAKE_VARS) VERILATOR="$(COVERAGE_VERILATOR)" \
	  $(COVERAGE_UNIT_BUILDS)

# The CRC harness has its own main, so the dump module is bound into its top
coverage-build-crc:
	@$(MAKE) -s --no-print-directory $(COVERAGE_MAKE_VARS) \
	  VERILATOR="$(COVERAGE_VERILATOR) +define+PL_COVERAGE_TOP=pl_crc32_64 $(COVERAGE_HOOK)" \
	  build-test-common-crc

# The harness recipe in dv/top builds in obj_dir, so the coverage copy has its own rule.
# A sub-make that moves TOP_HARNESS here gets the dv/top rule and must not see this one.
ifneq ($(origin TOP_HARNESS),command line)
$(COVERAGE_HARNESS): $(TOP_HARNESS_SRC) $(COVERAGE_HOOK) rtl/pl_top.f rtl/pl_checkers.f \
  $(shell find rtl -name '*.sv')
	@mkdir -p $(@D)
	@echo "build: top-level harness with coverage in $(@D)"
	@$(COVERAGE_VERILATOR) --cc --exe --build --assert -O2 -Wno-fatal -j $(COVERAGE_TOP_JOBS) \
	  --x-assign unique --x-initial unique --top-module pl_top_tb +define+PL_COVERAGE_TOP=pl_top_tb \
	  $(LINT_VLT) -f rtl/pl_top.f -f rtl/pl_checkers.f dv/top/pl_top_tb.sv $(COVERAGE_HOOK) \
	  $(filter %.cpp,$(TOP_HARNESS_SRC)) -CFLAGS "-O2 -std=c++17" -LDFLAGS -lz \
	  -Mdir $(@D) -o Vpl_top_tb >$(@D)/build.out 2>&1 || { tail -n 30 $(@D)/build.out; exit 1; }
endif
