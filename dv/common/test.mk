# Common block tests

COMMON_BUILD := build/common
COMMON_RTL := $(shell cat rtl/common/files.f)
COMMON_CHECKERS := $(shell cat rtl/common/checkers.f)
COMMON_VERILATOR := $(VERILATOR) --timing --assert -timescale 1ns/1ps -Wno-fatal \
  -j $(VERILATOR_JOBS) rtl/common/lint.vlt -f rtl/common/files.f -f rtl/common/checkers.f

# Testbenches: name, sources, top
COMMON_FIFO_TB := dv/common/pl_fifo_bench.sv dv/common/pl_fifo_tb.sv
COMMON_SKID_TB := dv/common/pl_skid_tb.sv
COMMON_RAM_TB := dv/common/pl_ram_tb.sv
COMMON_RESET_TB := dv/common/pl_reset_sync_tb.sv
COMMON_SECDED_TB := dv/common/pl_secded_bench.sv dv/common/pl_secded_timing_bench.sv \
  dv/common/pl_secded_tb.sv

TESTS += test-common-fifo test-common-skid test-common-ram test-common-reset
TESTS += test-common-crc
TESTS += test-common-fifo-4state test-common-skid-4state test-common-ram-4state
TESTS += test-common-reset-4state
TESTS += test-common-secded test-common-secded-4state

.PHONY: $(foreach t,fifo skid ram reset secded crc,test-common-$(t) build-test-common-$(t))
.PHONY: $(foreach t,fifo skid ram reset secded,test-common-$(t)-4state build-test-common-$(t)-4state)

# Build and run a testbench two-state, then four-state with its own file list
define common_sv_test
build-test-common-$(1): $(COMMON_BUILD)/$(1)/Vtb

$(COMMON_BUILD)/$(1)/Vtb: $(COMMON_RTL) $(COMMON_CHECKERS) $(2) rtl/common/lint.vlt $(COVERAGE_DEPS)
	@mkdir -p $$(@D)
	@echo "build: $(3) in $$(@D)"
	@$(COMMON_VERILATOR) --binary $(2) --top-module $(3) $$(call VERILATOR_COVERAGE,$(3)) \
	  -Mdir $$(@D) -o Vtb \
	  >$$(@D)/build.out 2>&1 || { tail -n 20 $$(@D)/build.out; exit 1; }

test-common-$(1): build-test-common-$(1)
	$(COMMON_BUILD)/$(1)/Vtb +verilator+seed+1

$(COMMON_BUILD)/$(1)-4state/files.f: $(2) rtl/common/files.f rtl/common/checkers.f
	@mkdir -p $$(@D)
	@cat rtl/common/files.f rtl/common/checkers.f >$$@
	@printf '%s\n' $(2) >>$$@

build-test-common-$(1)-4state: $(COMMON_BUILD)/$(1)-4state/files.f
	$$(call SIM4_ELAB_CMD,$$<,$(3))

test-common-$(1)-4state: build-test-common-$(1)-4state
	$$(call SIM4_RUN_CMD,$(COMMON_BUILD)/$(1)-4state/files.f,$(3),1)
endef

$(eval $(call common_sv_test,fifo,$(COMMON_FIFO_TB),pl_fifo_tb))
$(eval $(call common_sv_test,skid,$(COMMON_SKID_TB),pl_skid_tb))
$(eval $(call common_sv_test,ram,$(COMMON_RAM_TB),pl_ram_tb))
$(eval $(call common_sv_test,reset,$(COMMON_RESET_TB),pl_reset_sync_tb))
$(eval $(call common_sv_test,secded,$(COMMON_SECDED_TB),pl_secded_tb))

# CRC against zlib in a C++ harness
build-test-common-crc: $(COMMON_BUILD)/crc/Vtb

$(COMMON_BUILD)/crc/Vtb: rtl/common/pl_crc32_64.sv dv/common/pl_crc32_64_tb.cpp $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_crc32_64 harness in $(@D)"
	@$(VERILATOR) --cc --exe --build --assert -O2 -Wno-fatal -j $(VERILATOR_JOBS) \
	  rtl/common/pl_crc32_64.sv dv/common/pl_crc32_64_tb.cpp --top-module pl_crc32_64 \
	  $(call VERILATOR_COVERAGE,pl_crc32_64) \
	  -Mdir $(@D) -o Vtb -LDFLAGS -lz >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

test-common-crc: build-test-common-crc
	$(COMMON_BUILD)/crc/Vtb

# Checkers: legal traffic passes and each broken rule is caught
COMMON_CHECKERS_TB := dv/common/pl_checkers_tb.sv
TESTS += test-common-checkers test-common-checkers-4state
.PHONY: test-common-checkers build-test-common-checkers
.PHONY: test-common-checkers-4state build-test-common-checkers-4state

build-test-common-checkers: $(COMMON_BUILD)/checkers/Vtb

$(COMMON_BUILD)/checkers/Vtb: $(COMMON_RTL) $(COMMON_CHECKERS) $(COMMON_CHECKERS_TB) rtl/common/lint.vlt \
  $(COVERAGE_DEPS)
	@mkdir -p $(@D)
	@echo "build: pl_checkers_tb in $(@D)"
	@$(COMMON_VERILATOR) --binary $(COMMON_CHECKERS_TB) --top-module pl_checkers_tb \
	  $(call VERILATOR_COVERAGE,pl_checkers_tb) -Mdir $(@D) -o Vtb \
	  >$(@D)/build.out 2>&1 || { tail -n 20 $(@D)/build.out; exit 1; }

test-common-checkers: build-test-common-checkers
	dv/common/run_checker_cases.sh two-state $(COMMON_BUILD)/checkers/Vtb

$(COMMON_BUILD)/checkers-4state/files.f: $(COMMON_CHECKERS_TB) rtl/common/files.f rtl/common/checkers.f
	@mkdir -p $(@D)
	@cat rtl/common/files.f rtl/common/checkers.f >$@
	@printf '%s\n' $(COMMON_CHECKERS_TB) >>$@

build-test-common-checkers-4state: $(COMMON_BUILD)/checkers-4state/files.f
	$(call SIM4_ELAB_CMD,$<,pl_checkers_tb)

test-common-checkers-4state: build-test-common-checkers-4state
	dv/common/run_checker_cases.sh four-state \
	  $(call SIM4_RUN_CMD,$(COMMON_BUILD)/checkers-4state/files.f,pl_checkers_tb,1)
