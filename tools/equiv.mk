# Equivalence of the synthesized and routed netlists with the RTL

EQCHECK ?= eqcheck
EQUIV_BUDGET ?= 5400
EQUIV_THREADS ?= 2
EQUIV_BUILD = $(PNR_BUILD)/equiv
EQUIV_SIZES = $(or $(PNR_SIZES),$(SYN_PARAMS))
EQUIV_KINDS ?= synth routed
EQUIV_ALL_NETLISTS = synth:$(PNR_BUILD)/syn/$(PNR_TOP).v routed:$(PNR_RESULTS)/6_final.v
EQUIV_NETLISTS = $(filter $(addsuffix :%,$(EQUIV_KINDS)),$(EQUIV_ALL_NETLISTS))
EQUIV_LIBS = $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)

# Reference findings that name a source of x, listed before each run
EQUIV_X_FINDINGS = x undriven full_case parallel_case

# Write the job of one netlist. Arguments: job file, netlist name.
# Registers are free, and the checker then finds no partner of its own for the
# reset synchronizer that drives every clear, so its rule against pulses on clocks
# and clears is off. syn/check_controls.py covers those nets instead.
define EQUIV_JOB
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/$(2).v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(PNR_TOP)'"; \
  echo "verilog_design2_top: '$(PNR_TOP)'"; \
  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(EQUIV_LIBS)))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "control_rule: off"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; } >$(1)
endef

comma := ,
space := $(subst ,, )

.PHONY: equiv

equiv:
	@command -v $(EQCHECK) >/dev/null || { echo "equiv: $(EQCHECK) not found" >&2; exit 1; }
	@test -f $(PNR_BUILD)/syn/files.f || { echo "equiv: run make pnr-netlist or make pnr first" >&2; exit 1; }
	@test -d $(PNR_BUILD)/syn/stages || { echo "equiv: $(PNR_BUILD)/syn/stages is missing" >&2; exit 1; }
	@mkdir -p $(EQUIV_BUILD)
	@echo "equiv: writing the reference of $(PNR_TOP) with sizes '$(EQUIV_SIZES)'"
	@gatesyn ref --top $(PNR_TOP) -D PL_RAM_MACROS $(addprefix -G ,$(EQUIV_SIZES)) \
	  $(addprefix --lib ,$(EQUIV_LIBS)) \
	  --findings $(EQUIV_BUILD)/findings.txt -o $(EQUIV_BUILD)/ref.v \
	  -f $(PNR_BUILD)/syn/files.f >$(EQUIV_BUILD)/ref.log 2>&1 \
	  || { tail -n 20 $(EQUIV_BUILD)/ref.log; exit 1; }
	@test -f $(EQUIV_BUILD)/findings.txt || { echo "equiv: the reference wrote no findings" >&2; exit 1; }
	@if grep -q '\[SV-276\]' $(EQUIV_BUILD)/ref.log; then \
	  grep '\[SV-276\]' $(EQUIV_BUILD)/ref.log; \
	  echo "equiv: FAILED: an indexed read of the RTL can pass the end of its array (SV-276)" >&2; exit 1; \
	fi
	@test -n "$(EQUIV_NETLISTS)" || { echo "equiv: EQUIV_KINDS names no netlist" >&2; exit 1; }
	@x_places=$$(grep -cE '^($(subst $(space),|,$(EQUIV_X_FINDINGS))) ' $(EQUIV_BUILD)/findings.txt); \
	echo "equiv: the reference names $$x_places sources of x, and the netlist must match whatever they hold"; \
	grep -E '^($(subst $(space),|,$(EQUIV_X_FINDINGS))) ' $(EQUIV_BUILD)/findings.txt | sed 's/^/equiv:   /'; \
	status=0; \
	for entry in $(EQUIV_NETLISTS); do \
	  name=$${entry%%:*}; netlist=$${entry#*:}; work=$(EQUIV_BUILD)/$$name; \
	  if [ ! -f $$netlist ]; then echo "equiv: $$netlist is missing" >&2; status=1; continue; fi; \
	  rm -rf $$work; mkdir -p $$work/in; \
	  echo "equiv: checking the clock and clear nets of the $$name netlist"; \
	  python3 syn/check_controls.py --netlist $$netlist --top $(PNR_TOP) \
	    $(addprefix --lib ,$(EQUIV_LIBS)) --clock clk --reset rst_n \
	    --synchronizer u_reset_sync. >$$work/controls.log 2>&1; result=$$?; \
	  tail -n 2 $$work/controls.log; \
	  if [ $$result -ne 0 ]; then echo "equiv: $$name netlist FAILED the control check" >&2; status=1; fi; \
	  cp $(EQUIV_BUILD)/ref.v $(EQUIV_BUILD)/ref.v.boxes $$work/in/; \
	  cp $$netlist $$work/in/$$name.v; \
	  cp -r $(PNR_BUILD)/syn/stages $$work/in/stages; \
	  $(call EQUIV_JOB,$$work/job.yaml,$$name); \
	  echo "equiv: proving the $$name netlist with $(EQUIV_THREADS) threads, log in $$work/eqcheck.log"; \
	  start=$$(date +%s); \
	  ( cd $$work && $(EQCHECK) --config job.yaml >run.out 2>&1 ); result=$$?; \
	  echo "equiv: $$name proof took $$(( $$(date +%s) - start )) s"; \
	  grep -o '"hints":"[^"]*"' $$work/report.json || echo "equiv: report.json names no hints"; \
	  grep -h 'Verdict' $$work/eqcheck.log | tail -n 1 | sed 's/^.*Verdict/Verdict/'; \
	  if [ $$result -eq 0 ]; then echo "equiv: $$name netlist equivalent"; \
	  else echo "equiv: $$name netlist FAILED (exit $$result)" >&2; status=1; fi; \
	done; \
	exit $$status
