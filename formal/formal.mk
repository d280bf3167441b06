# Formal proofs: each proof has a prove task and a cover task, and its properties also run
# as concurrent assertions in a simulation of the same harness

FORMAL_BUILD := build/formal
FORMAL_PROOFS := kill arb_grant arb_network arbiter smp pair_sequencer wheel secded
FORMAL_TOOLS := sby yosys yices-smt2 bitwuzla
FORMAL_SIM_SEED ?= 1

FORMAL_kill_SOURCES := rtl/pl_pkg.sv rtl/control/pl_control_pkg.sv rtl/common/pl_fifo.sv \
  rtl/common/pl_ram_1rw.sv rtl/control/pl_kill_reset.sv rtl/control/pl_kill_ring.sv \
  rtl/control/pl_kill_walk.sv rtl/control/pl_kill.sv formal/kill/pl_kill_formal.sv formal/kill/pl_kill_formal_tb.sv
FORMAL_arb_grant_SOURCES := rtl/pl_pkg.sv rtl/ingress/pl_ingress_pkg.sv \
  rtl/ingress/pl_arb_grant.sv rtl/ingress/pl_arb_credits.sv \
  formal/arb_grant/pl_arb_grant_formal.sv formal/arb_grant/pl_arb_grant_formal_tb.sv
FORMAL_arb_network_SOURCES := rtl/pl_pkg.sv rtl/ingress/pl_ingress_pkg.sv \
  rtl/ingress/pl_arb_cx_stage.sv rtl/ingress/pl_arb_sorter.sv rtl/ingress/pl_arb_merger.sv \
  formal/arb_network/pl_arb_network_formal.sv formal/arb_network/pl_arb_network_formal_tb.sv

# The whole arbiter is proved at a reduced size, from its own copy of the shared package
FORMAL_arbiter_SOURCES := formal/arbiter/pl_pkg_reduced.sv rtl/ingress/pl_ingress_pkg.sv \
  rtl/ingress/pl_arb_step_pkg.sv rtl/common/pl_fifo.sv rtl/ingress/pl_arb_cancel_bucket.sv \
  rtl/ingress/pl_arb_request.sv rtl/ingress/pl_arb_cx_stage.sv rtl/ingress/pl_arb_sorter.sv \
  rtl/ingress/pl_arb_merger.sv rtl/ingress/pl_arb_grant.sv rtl/ingress/pl_arb_credits.sv \
  rtl/ingress/pl_arb_tags.sv rtl/ingress/pl_arb_admission.sv rtl/ingress/pl_arbiter.sv \
  formal/arbiter/pl_arbiter_formal.sv formal/arbiter/pl_arbiter_formal_tb.sv

# The self-match ladder is proved at two level counts, each as its own prove and cover task
FORMAL_smp_SOURCES := rtl/pl_pkg.sv rtl/lane/pl_lane_pkg.sv rtl/lane/pl_smp_update.sv \
  rtl/lane/pl_smp_check.sv formal/smp/pl_smp_formal.sv formal/smp/pl_smp_formal_bench.sv \
  formal/smp/pl_smp_formal_tb.sv
FORMAL_smp_TASKS := prove_2 cover_2 prove_3 cover_3

# The pair sequencer is proved with eight handles, four ports and four accounts, and scrub
# intervals up to 7
FORMAL_pair_sequencer_SOURCES := rtl/pl_pkg.sv rtl/lane/pl_lane_pkg.sv rtl/lane/pl_scrubber.sv \
  rtl/lane/pl_pair_sequencer.sv formal/pair_sequencer/pl_pair_sequencer_formal.sv \
  formal/pair_sequencer/pl_pair_sequencer_formal_bench.sv \
  formal/pair_sequencer/pl_pair_sequencer_formal_tb.sv

# The wheel's engine is proved by k-induction with 4 timers, 2 buckets and 4-bit ticks, then
# with 8 timers, 4 buckets and 6-bit ticks, and covered at the smaller size
FORMAL_wheel_SOURCES := rtl/pl_pkg.sv rtl/common/pl_ram_1r1w.sv rtl/lane/pl_ack_wheel_ram.sv \
  rtl/lane/pl_ack_wheel_lap.sv \
  rtl/lane/pl_ack_wheel_engine.sv formal/wheel/pl_wheel_formal.sv \
  formal/wheel/pl_wheel_formal_bench.sv formal/wheel/pl_wheel_formal_tb.sv
FORMAL_wheel_TASKS := prove prove_8 cover

# The SECDED codec has no state, so a check of depth 1 covers every input. Each width first
# proves the syndrome step for any word, which its decode proof then takes as given.
FORMAL_secded_SOURCES := rtl/common/pl_secded_pkg.sv rtl/common/pl_secded_enc.sv \
  rtl/common/pl_secded_dec.sv formal/secded/pl_secded_formal.sv \
  formal/secded/pl_secded_formal_step.sv formal/secded/pl_secded_formal_bench.sv \
  formal/secded/pl_secded_formal_tb.sv
FORMAL_secded_TASKS := step_247 prove_247 step_218 prove_218 step_23 prove_23 cover cover_step

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_PROOFS))

# Run one task of a proof and pass only on PASS. Arguments: proof, task.
define FORMAL_TASK
mkdir -p $(FORMAL_BUILD)
echo "formal: $(1) $(2), depth $$(sed -n 's/^$(2): depth //p' formal/$(1)/$(1).sby)"
start=$$(date +%s); \
sby -f -d $(FORMAL_BUILD)/$(1)_$(2) formal/$(1)/$(1).sby $(2) >$(FORMAL_BUILD)/$(1)_$(2).log 2>&1; \
status=$$?; \
grep -h 'summary: \(engine_0 (\|successful\|failed\|unreached\)' $(FORMAL_BUILD)/$(1)_$(2).log | \
  sed 's/^SBY  *[0-9:]* \[[^]]*\] summary: /  /'; \
$(if $(filter cover%,$(2)),echo "  $$(grep -c 'Reached cover statement' \
  $(FORMAL_BUILD)/$(1)_$(2)/logfile.txt) covers reached"; )\
echo "formal: $(1) $(2) $$(cut -d' ' -f1 $(FORMAL_BUILD)/$(1)_$(2)/status 2>/dev/null || echo ERROR)" \
  "in $$(( $$(date +%s) - start )) s"; \
exit $$status
endef

define FORMAL_NEWLINE


endef

# Run a proof's tasks in order, prove then cover unless the proof lists its own
FORMAL_TASKS_OF = $(or $(FORMAL_$(1)_TASKS),prove cover)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@$(foreach task,$(call FORMAL_TASKS_OF,$*),$(call FORMAL_TASK,$*,$(task))$(FORMAL_NEWLINE))

$(FORMAL_BUILD)/%_sim.f: formal/formal.mk
	@mkdir -p $(@D)
	@printf '%s\n' $(FORMAL_$*_SOURCES) >$@

$(addprefix formal-sim-,$(FORMAL_PROOFS)): formal-sim-%: $(FORMAL_BUILD)/%_sim.f
	@echo "formal: $* properties in simulation, seed $(FORMAL_SIM_SEED)"
	@$(call SIM4_RUN_CMD,$<,pl_$*_formal_tb,$(FORMAL_SIM_SEED))
