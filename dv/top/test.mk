# Top-level harness and tests

# Folder of the harness model; a second work area can build its own beside the first
TOP_OBJ ?= obj_dir
TOP_HARNESS := $(TOP_OBJ)/Vpl_top_tb
TOP_HARNESS_SRC := dv/top/pl_top_tb.sv $(wildcard dv/top/*.cpp) $(wildcard dv/top/*.h)
TOP_RUN := $(TOP_HARNESS) +verilator+rand+reset+2

# The harness compiles alone on every core before the other builds start
TEST_BUILDS += $(TOP_HARNESS)
TEST_BUILD_FIRST += $(TOP_HARNESS)

# Build the harness. Arguments: folder, then extra Verilator options. Code that runs once, at
# construction, initial and final, is compiled without optimization, because the coverage
# counters make those functions huge and slow to optimize.
define top_harness_build
$(1)/Vpl_top_tb: $(TOP_HARNESS_SRC) $(wildcard rtl/pl_top.f rtl/pl_checkers.f) $(shell find rtl -name '*.sv') \
  $(COVERAGE_DEPS)
	@test -f rtl/pl_top.f || { echo "build: rtl/pl_top.f is missing"; exit 1; }
	@mkdir -p build/top $(1)
	@echo "build: top-level harness in $(1)"
	@$$(VERILATOR) --cc --exe --build --assert -O2 -Wno-fatal -j $$(TOP_HARNESS_JOBS) \
	  --x-assign unique --x-initial unique --top-module pl_top_tb $(2) \
	  $$(LINT_VLT) -f rtl/pl_top.f -f rtl/pl_checkers.f dv/top/pl_top_tb.sv \
	  $$(filter %.cpp,$$(TOP_HARNESS_SRC)) -CFLAGS -std=c++17 -LDFLAGS -lz \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0" \
	  -Mdir $(1) -o Vpl_top_tb >$(1)/build.out 2>&1 || { tail -n 30 $(1)/build.out; exit 1; }
endef

$(eval $(call top_harness_build,$(TOP_OBJ),$(call VERILATOR_COVERAGE,pl_top_tb)))

# The same harness on the RTL at the table sizes of the layout, without coverage counters
TOP_LAYOUT_OBJ ?= build/top-layout
TOP_LAYOUT_HARNESS := $(TOP_LAYOUT_OBJ)/Vpl_top_tb
TOP_LAYOUT_RUN := $(TOP_LAYOUT_HARNESS) +verilator+rand+reset+2
TEST_BUILDS += $(TOP_LAYOUT_HARNESS)
TEST_BUILD_FIRST += $(TOP_LAYOUT_HARNESS)
$(eval $(call top_harness_build,$(TOP_LAYOUT_OBJ),+define+PL_TB_SIZED $(addprefix -G,$(PNR_PARAMS))))

# Test name, then the harness options (every test has fixed seeds)
TOP_TESTS := \
  idle-latency@--scenario=idle-latency \
  one-port@--scenario=one-port \
  random-1@--scenario=random~--seed=1~--cycles=40000~+verilator+seed+1 \
  random-2@--scenario=random~--seed=2~--cycles=40000~+verilator+seed+2 \
  random-3@--scenario=random~--seed=3~--cycles=40000~+verilator+seed+3~--no-backpressure \
  reset@--scenario=reset~--seed=5~--cycles=20000~+verilator+seed+5 \
  reset-idle@--scenario=reset-idle~--seed=9~+verilator+seed+9 \
  reset-stale-token@--scenario=reset-idle~--fault=stale-token~--seed=10~+verilator+seed+10 \
  faults-1@--scenario=faults~--seed=51~--cycles=30000~+verilator+seed+51 \
  faults-2@--scenario=faults~--seed=52~--cycles=30000~+verilator+seed+52 \
  flood@--scenario=flood~--flood-port=3~--seed=11 \
  kill@--scenario=kill~--scope=account:7~--action=cancel-on-kill~--seed=4 \
  kill-walk@--scenario=kill~--scope=account:7~--action=cancel-on-kill~--seed=4~--expect-walk \
  kill-walk-stall@--scenario=kill~--scope=account:7~--action=cancel-on-kill~--seed=4~--expect-walk~--stall-session=2 \
  kill-port@--scenario=kill~--scope=port:5~--action=inhibit~--seed=6 \
  kill-session@--scenario=kill~--scope=session:2~--action=inhibit~--seed=7 \
  kill-session-walk@--scenario=kill~--scope=session:2~--action=cancel-on-kill~--seed=7~--expect-walk \
  kill-global@--scenario=kill~--scope=global~--action=inhibit~--seed=8 \
  kill-global-walk@--scenario=kill~--scope=global~--action=cancel-on-kill~--seed=8~--expect-walk \
  isolation@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000 \
  isolation-walk@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000~--trip-flood \
  isolation-ack@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000~--ack-timeout=533000 \
  random-ack@--scenario=random~--seed=1~--cycles=40000~+verilator+seed+1~--no-backpressure~--targets~--ack-timeout=533000 \
  fairness@--scenario=fairness~--seed=13~--cycles=40000 \
  backpressure@--scenario=backpressure~--seed=14~--cycles=30000 \
  reasons@--scenario=reasons \
  lifecycle@--scenario=lifecycle \
  dc-overfill@--scenario=dc-anomaly~--fault=overfill~--seed=21 \
  dc-mismatch@--scenario=dc-anomaly~--fault=mismatch~--seed=22 \
  dc-unknown-token@--scenario=dc-anomaly~--fault=unknown-token~--seed=23 \
  dc-stale-generation@--scenario=dc-anomaly~--fault=stale-generation~--seed=24 \
  dc-epoch@--scenario=dc-anomaly~--fault=epoch~--seed=25 \
  table-full@--scenario=table-full \
  table-full-walk@--scenario=table-full~--expect-walk \
  price-gap@--scenario=price-gap \
  rate-edge@--scenario=rate-edge \
  rate-depth-lower@--scenario=rate-depth-lower~--seed=39~+verilator+seed+39 \
  cancel-depth-lower@--scenario=cancel-depth-lower~--seed=40~+verilator+seed+40 \
  echo-lost@--scenario=echo~--fault=lost~--seed=31 \
  echo-corrupt@--scenario=echo~--fault=corrupt~--seed=32 \
  echo-duplicate@--scenario=echo~--fault=duplicate~--seed=33 \
  echo-extra@--scenario=echo~--fault=extra~--seed=34 \
  echo-aged@--scenario=echo~--fault=delayed~--seed=35 \
  echo-timeout-enable@--scenario=echo-timeout~--fault=in-time~--seed=36 \
  echo-timeout-lost@--scenario=echo-timeout~--fault=lost~--seed=37 \
  echo-timeout-off@--scenario=echo-timeout~--fault=off~--seed=38 \
  kill-bound@--scenario=kill-bound~--seed=41 \
  kill-queued-account@--scenario=kill-queued~--scope=account:7~--seed=42 \
  kill-queued-port@--scenario=kill-queued~--scope=port:5~--seed=43 \
  kill-queued-session@--scenario=kill-queued~--scope=session:2~--seed=44 \
  kill-queued-account-mismatch@--scenario=kill-queued~--scope=account:7~--fault=mismatch~--seed=45 \
  kill-queued-account-overfill@--scenario=kill-queued~--scope=account:7~--fault=overfill~--seed=46 \
  kill-queued-account-deadline@--scenario=kill-queued~--scope=account:7~--fault=deadline~--seed=47 \
  dead-head-record@--scenario=dead-head-record~--seed=48 \
  same-cycle@--scenario=same-cycle \
  session-modes@--scenario=session-modes \
  ack-deadline@--scenario=ack-deadline \
  expired-cancel-walk@--scenario=expired-cancel-walk~--ack-timeout=1000~--seed=61~+verilator+seed+61 \
  wheel-laps@--scenario=wheel-laps~--seed=62~--watchdog=700000~+verilator+seed+62 \
  deadline-reset@--scenario=reset~--seed=5~--cycles=20000~+verilator+seed+5~--ack-timeout=4000 \
  deadline-faults@--scenario=faults~--seed=51~--cycles=30000~+verilator+seed+51~--ack-timeout=5000 \
  deadline-random-2000@--scenario=random~--seed=1~--cycles=40000~+verilator+seed+1~--ack-timeout=2000 \
  deadline-random-3000@--scenario=random~--seed=2~--cycles=40000~+verilator+seed+2~--ack-timeout=3000 \
  deadline-burst@--scenario=deadline-burst~--seed=71~--load=0.015~+verilator+seed+71 \
  deadline-burst-full@--scenario=deadline-burst~--seed=72~--load=0.06~+verilator+seed+72 \
  deadline-burst-1000@--scenario=deadline-burst~--seed=173~--load=0.03~+verilator+seed+173~--ack-timeout=1000 \
  deadline-burst-3000@--scenario=deadline-burst~--seed=174~--load=0.02~+verilator+seed+174~--ack-timeout=3000 \
  deadline-burst-1200@--scenario=deadline-burst~--seed=206~--load=0.025~+verilator+seed+206~--ack-timeout=1200 \
  deadline-faults-long@--scenario=faults~--seed=338~--cycles=30000~+verilator+seed+338~--ack-timeout=100000 \
  faults-3@--scenario=faults~--seed=336~--cycles=20000~+verilator+seed+336 \
  registers@--scenario=registers \
  pairs@--scenario=pairs \
  notional-edges@--scenario=notional-edges~--seed=241~+verilator+seed+241 \
  watchdogs@--scenario=watchdogs \
  dc-timing@--scenario=dc-timing \
  fill-during-replace@--scenario=fill-during-replace \
  ring-overflow@--scenario=ring-overflow~--seed=71~+verilator+seed+71 \
  reset-during-walk@--scenario=reset-during-walk~--seed=72~+verilator+seed+72 \
  reset-during-walk-timeout@--scenario=reset-during-walk~--walk-timeout=3000~--seed=73~+verilator+seed+73 \
  epoch@--scenario=epoch~--seed=74~+verilator+seed+74 \
  smp-random-1@--scenario=smp-random~--seed=81~--cycles=24000~--load=0.03~+verilator+seed+81 \
  smp-random-2@--scenario=smp-random~--seed=82~--cycles=24000~--load=0.03~+verilator+seed+82 \
  smp-random-3@--scenario=smp-random~--seed=83~--cycles=24000~--load=0.03~+verilator+seed+83~--no-backpressure \
  idle-latency-smp@--scenario=idle-latency~--smp \
  isolation-smp@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000~--smp \
  isolation-walk-smp@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000~--trip-flood~--smp \
  isolation-ack-smp@--scenario=flood~--flood-port=0~--seed=12~--cycles=40000~--ack-timeout=533000~--smp \
  random-ack-smp@--scenario=random~--seed=1~--cycles=40000~+verilator+seed+1~--no-backpressure~--targets~--ack-timeout=533000~--smp \
  fairness-smp@--scenario=fairness~--seed=13~--cycles=40000~--smp \
  smp-cross@--scenario=smp-cross~--seed=81~+verilator+seed+81 \
  smp-nonparticipant@--scenario=smp-nonparticipant~--seed=82~+verilator+seed+82 \
  smp-replace@--scenario=smp-replace~--seed=83~+verilator+seed+83 \
  smp-finish@--scenario=smp-finish~--seed=84~+verilator+seed+84 \
  smp-distance@--scenario=smp-distance~--seed=85~+verilator+seed+85 \
  smp-depth@--scenario=smp-depth~--seed=86~+verilator+seed+86 \
  smp-participation@--scenario=smp-participation~--seed=87~+verilator+seed+87 \
  smp-table-full@--scenario=smp-table-full~--seed=88~+verilator+seed+88 \
  smp-kill@--scenario=smp-kill~--seed=89~+verilator+seed+89 \
  smp-reset@--scenario=smp-reset~--seed=90~--cycles=20000~+verilator+seed+90 \
  smp-same-price-join@--scenario=smp-same-price-join~--seed=91~+verilator+seed+91 \
  smp-fill-replace@--scenario=smp-fill-replace~--seed=92~+verilator+seed+92 \
  smp-leave@--scenario=smp-leave~--seed=93~+verilator+seed+93 \
  smp-entry-symbol@--scenario=smp-entry-symbol~--seed=242~+verilator+seed+242 \
  throughput-orders@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--seed=101~+verilator+seed+101 \
  throughput-cancels@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--seed=102~+verilator+seed+102 \
  throughput-cancels-dc@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--seed=103~+verilator+seed+103 \
  throughput-orders-smp@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--smp~--sessions=port~--seed=104~+verilator+seed+104 \
  throughput-cancels-smp@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--smp~--sessions=port~--seed=105~+verilator+seed+105 \
  throughput-cancels-dc-smp@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--smp~--sessions=port~--seed=106~+verilator+seed+106 \
  throughput-cancels-ack@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--ack-timeout=533000~--seed=102~+verilator+seed+102 \
  throughput-orders-ack@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--ack-timeout=263500~--seed=101~+verilator+seed+101 \
  throughput-orders-ack-271k@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--ack-timeout=271000~--seed=101~+verilator+seed+101 \
  throughput-orders-ack-533k@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--ack-timeout=533000~--seed=101~+verilator+seed+101 \
  throughput-orders-ack-4m@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--ack-timeout=4203160~--seed=101~+verilator+seed+101 \
  throughput-cancels-ack-263k@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--ack-timeout=263500~--seed=102~+verilator+seed+102 \
  throughput-cancels-ack-271k@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--ack-timeout=271000~--seed=102~+verilator+seed+102 \
  throughput-cancels-ack-4m@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--ack-timeout=4203160~--seed=102~+verilator+seed+102 \
  throughput-cancels-dc-ack-263k@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--ack-timeout=263500~--seed=103~+verilator+seed+103 \
  throughput-cancels-dc-ack-271k@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--ack-timeout=271000~--seed=103~+verilator+seed+103 \
  throughput-cancels-dc-ack-533k@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--ack-timeout=533000~--seed=103~+verilator+seed+103 \
  throughput-cancels-dc-ack-4m@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--ack-timeout=4203160~--seed=103~+verilator+seed+103 \
  throughput-orders-off-on@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--sessions=port~--ack-timeout=263500~--wheel-off-on~--seed=101~+verilator+seed+101 \
  throughput-cancels-off-on@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--sessions=port~--ack-timeout=263500~--wheel-off-on~--seed=102~+verilator+seed+102 \
  throughput-cancels-dc-off-on@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--sessions=port~--ack-timeout=263500~--wheel-off-on~--seed=103~+verilator+seed+103 \
  throughput-orders-ack-smp@--scenario=throughput~--mac=100g~--mix=orders~--dropcopy=full~--smp~--sessions=port~--ack-timeout=533000~--seed=104~+verilator+seed+104 \
  throughput-cancels-ack-smp@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=idle~--smp~--sessions=port~--ack-timeout=533000~--seed=105~+verilator+seed+105 \
  throughput-cancels-dc-ack-smp@--scenario=throughput~--mac=100g~--mix=cancels~--dropcopy=full~--smp~--sessions=port~--ack-timeout=533000~--seed=106~+verilator+seed+106 \
  deadline-laps@--scenario=deadline-laps~--seed=181~+verilator+seed+181 \
  deadline-rewrite@--scenario=deadline-rewrite~--seed=182~+verilator+seed+182 \
  lane-account-pair@--scenario=lane-account-pair~--seed=111~+verilator+seed+111 \
  lane-port-pair@--scenario=lane-port-pair~--seed=112~+verilator+seed+112 \
  lane-dc-cancel@--scenario=lane-dc-cancel~--seed=113~+verilator+seed+113 \
  lane-unwind-new@--scenario=lane-unwind-new~--seed=114~+verilator+seed+114 \
  lane-replace-cross@--scenario=lane-replace-cross~--seed=115~+verilator+seed+115 \
  lane-quota-fill@--scenario=lane-quota-fill~--seed=116~+verilator+seed+116 \
  isolation-one-slot@--scenario=flood~--flood-port=0~--flood-slot=0~--quota=512~--seed=12~--cycles=40000 \
  reset-uneven-lanes@--scenario=reset-uneven-lanes~--seed=117~+verilator+seed+117 \
  lane-smp-distance@--scenario=lane-smp-distance~--seed=118~+verilator+seed+118 \
  lane-smp-select@--scenario=lane-smp-select~--seed=119~+verilator+seed+119 \
  lane-two-trips@--scenario=lane-two-trips~--seed=120~+verilator+seed+120 \
  lane-kill-walk@--scenario=lane-kill-walk~--seed=121~+verilator+seed+121 \
  lane-reset-first@--scenario=reset~--mac=100g~--seed=122~--cycles=20000~+verilator+seed+122 \
  lane-random-1@--scenario=lane-random~--mac=100g~--seed=131~--cycles=30000~--load=0.06~+verilator+seed+131 \
  lane-random-2@--scenario=lane-random~--mac=100g~--seed=132~--cycles=30000~--load=0.06~+verilator+seed+132 \
  lane-random-3@--scenario=lane-random~--mac=100g~--seed=133~--cycles=30000~--load=0.08~+verilator+seed+133~--no-backpressure \
  lane-report-exact@--scenario=lane-report-exact~--seed=141~+verilator+seed+141 \
  lane-quota-lowered@--scenario=lane-quota-lowered~--seed=142~+verilator+seed+142 \
  lane-counters@--scenario=lane-counters~--seed=143~+verilator+seed+143 \
  lane-free-gap@--scenario=lane-free-gap~--seed=144~+verilator+seed+144 \
  lane-walk-report@--scenario=lane-walk-report~--seed=145~+verilator+seed+145 \
  lane-two-trips-scope@--scenario=lane-two-trips-scope~--seed=146~+verilator+seed+146 \
  lane-unwind-block@--scenario=lane-unwind-block~--seed=147~+verilator+seed+147 \
  ecc-registers@--scenario=ecc-registers~--seed=201~+verilator+seed+201 \
  ecc-saturate@--scenario=ecc-saturate~--seed=202~+verilator+seed+202 \
  ecc-single@--scenario=ecc-single~--seed=203~+verilator+seed+203 \
  ecc-double@--scenario=ecc-double~--seed=204~+verilator+seed+204 \
  ecc-free-entry@--scenario=ecc-free-entry~--seed=205~+verilator+seed+205 \
  ecc-walk@--scenario=ecc-walk~--seed=206~+verilator+seed+206 \
  ecc-unwind@--scenario=ecc-unwind~--seed=207~+verilator+seed+207 \
  ecc-scrub-off@--scenario=ecc-scrub-off~--seed=208~+verilator+seed+208 \
  ecc-quiet-writes@--scenario=ecc-quiet-writes~--seed=209~+verilator+seed+209 \
  ecc-double-unseen@--scenario=ecc-double-unseen~--seed=210~+verilator+seed+210 \
  ecc-random-1@--scenario=ecc-random~--seed=211~--cycles=30000~+verilator+seed+211 \
  ecc-random-2@--scenario=ecc-random~--seed=212~--cycles=30000~+verilator+seed+212 \
  ecc-random-3@--scenario=ecc-random~--seed=213~--cycles=30000~--load=0.06~+verilator+seed+213~--no-backpressure \
  cancel-over-walk@--scenario=cancel-over-walk~--seed=221~+verilator+seed+221 \
  cancel-over-resent@--scenario=cancel-over-resent~--seed=222~+verilator+seed+222 \
  cancel-two-rejects@--scenario=cancel-two-rejects~--seed=223~+verilator+seed+223 \
  cancel-third@--scenario=cancel-third~--seed=224~+verilator+seed+224 \
  cancel-walk-own@--scenario=cancel-walk-own~--seed=225~+verilator+seed+225 \
  cancel-release@--scenario=cancel-release~--seed=226~+verilator+seed+226 \
  cancel-unwind-second@--scenario=cancel-unwind-second~--seed=227~+verilator+seed+227 \
  cancel-answer-order@--scenario=cancel-answer-order~--seed=228~+verilator+seed+228 \
  cancel-lost-twice@--scenario=cancel-lost-twice~--seed=229~+verilator+seed+229 \
  cancel-gate-lost@--scenario=cancel-gate-lost~--seed=230~+verilator+seed+230 \
  cancel-unwind-zero@--scenario=cancel-unwind-zero~--seed=231~+verilator+seed+231 \
  cancel-repair-refused@--scenario=cancel-repair-refused~--seed=232~+verilator+seed+232 \
  cancel-new-order-clear@--scenario=cancel-new-order-clear~--seed=233~+verilator+seed+233

# Tests on the harness at the layout sizes
TOP_LAYOUT_TESTS := \
  throughput-layout@--scenario=throughput~--mac=100g~--mix=cancels~--layout-sizes~--sessions=port~--seed=107~+verilator+seed+107 \
  ecc-scrub-pass-layout@--scenario=throughput~--mac=100g~--mix=orders~--layout-sizes~--sessions=port~--scrub-pass~--seed=109~+verilator+seed+109

TESTS += $(foreach t,$(TOP_TESTS) $(TOP_LAYOUT_TESTS),test-top-$(firstword $(subst @, ,$(t))))
COVERAGE_SKIP += $(foreach t,$(TOP_LAYOUT_TESTS),test-top-$(firstword $(subst @, ,$(t))))

# Arguments: test name, options, harness, run command
define top_test
.PHONY: test-top-$(1) build-test-top-$(1)
build-test-top-$(1): $(3)

test-top-$(1): build-test-top-$(1)
	$(4) $(subst ~, ,$(2))
endef

top_name = $(firstword $(subst @, ,$(1)))
top_options = $(word 2,$(subst @, ,$(1)))
$(foreach t,$(TOP_TESTS),$(eval $(call top_test,$(call top_name,$(t)),$(call top_options,$(t)),$(TOP_HARNESS),$(TOP_RUN))))
$(foreach t,$(TOP_LAYOUT_TESTS),$(eval $(call top_test,$(call top_name,$(t)),$(call top_options,$(t)),\
  $(TOP_LAYOUT_HARNESS),$(TOP_LAYOUT_RUN))))
