SHELL    := bash
BUILDS   := full reduced one_thread no_fp no_load_spec
OUT      := build

.PHONY: all lint test test-mutants elab model mutants coverage synth t4 formal clean
.PHONY: $(addprefix elab-,$(BUILDS)) $(addprefix lint-,$(BUILDS))
all: lint test elab

lint: $(addprefix lint-,$(BUILDS))
	@echo "lint: clean"

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "verilator -Wall $*"
	@verilator --lint-only -Wall -f rtl/wb_$*.f --top-module wb_top
	@echo "slang $*"
	@slang -q -f rtl/wb_$*.f --top wb_top

test:
	scripts/run_tests.sh $(OUT)/test

# test and planted faults from one job queue
test-mutants:
	MUTANTS=$(OUT)/mutants scripts/run_tests.sh $(OUT)/test

# line, branch and cover-point counts of the last make test or make test-mutants
coverage:
	scripts/coverage.sh $(OUT)/test

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@scripts/elab.sh $* $(OUT)/elab

model:
	model/run.sh $(OUT)/model

mutants:
	scripts/mutants.sh run $(OUT)/mutants

SYN_OUT    := $(OUT)/syn
PNR_OUT    := $(OUT)/pnr
CELL_LIMIT := 60000
CORES      ?= 4
SYNTH_BUILDS ?= full reduced
ORFS       = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(CORES)

# units of wb_top, largest first, laid out PNR_JOBS at a time when the whole build is too large
PNR_UNITS  := wb_iq_int wb_iq_mem wb_rat wb_freelist wb_rob wb_commit wb_recover wb_dispatch \
              wb_recover_err wb_replay wb_replay_retry wb_ras
PNR_JOBS   ?= 4
PNR_ORFS   = $(ORFS) DESIGN_CONFIG=$(CURDIR)/$(PNR_OUT)/src/syn/config.mk WB_BUILD=reduced \
             WB_TOP=$(UNIT) WORK_HOME=$(CURDIR)/$(PNR_OUT)/$(UNIT)

.PHONY: pnr pnr-unit pnr-route gate
# Every build is synthesized and timed even after another has failed. A build fails on a
# failed step, a missing report or a negative worst setup slack.
synth:
	@status=0; for b in $(SYNTH_BUILDS); do \
	  mkdir -p $(SYN_OUT)/$$b; \
	  echo "synth $$b: $(SYN_OUT)/$$b/synth.log"; \
	  $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WB_BUILD=$$b \
	    WORK_HOME=$(CURDIR)/$(SYN_OUT)/$$b synth > $(SYN_OUT)/$$b/synth.log 2>&1 || \
	    { echo "synth $$b: failed"; status=1; continue; }; \
	  syn/cells.sh $(SYN_OUT)/$$b/reports/asap7/wb_top_$$b/base/synth_stat.txt || status=1; \
	  WB_NETLIST=$(SYN_OUT)/$$b/results/asap7/wb_top_$$b/base/1_2_yosys.v WB_SDC=syn/constraints.sdc \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_OUT)/$$b/sta.rpt 2>&1 || \
	    { echo "sta $$b: failed"; status=1; }; \
	  syn/slack.sh $(SYN_OUT)/$$b/sta.rpt || status=1; \
	  echo "ten worst paths: $(SYN_OUT)/$$b/sta.rpt"; \
	done; exit $$status

# one unit alone, e.g. make synth-unit UNIT=wb_iq_mem BUILD=full, with the port
# budgets of its instance in wb_top (syn/budgets.tcl in the reduced build, half
# the period between units in another build)
UNIT  ?= wb_iq_mem
BUILD ?= full
UNIT_OUT = $(SYN_OUT)/$(UNIT)_$(BUILD)

.PHONY: synth-unit
synth-unit:
	@mkdir -p $(UNIT_OUT)
	@echo "synth $(UNIT) $(BUILD): $(UNIT_OUT)/synth.log"
	@$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WB_BUILD=$(BUILD) WB_TOP=$(UNIT) \
	  WORK_HOME=$(CURDIR)/$(UNIT_OUT) synth > $(UNIT_OUT)/synth.log 2>&1 || \
	  { echo "synth $(UNIT): failed"; exit 1; }
	@syn/cells.sh $(UNIT_OUT)/reports/asap7/$(UNIT)_$(BUILD)/base/synth_stat.txt
	@WB_TOP=$(UNIT) WB_BUILD=$(BUILD) WB_NETLIST=$(UNIT_OUT)/results/asap7/$(UNIT)_$(BUILD)/base/1_2_yosys.v \
	  WB_SDC=syn/constraints.sdc sta -no_init -no_splash -exit syn/sta.tcl > $(UNIT_OUT)/sta.rpt 2>&1 || \
	  { echo "sta $(UNIT): failed, $(UNIT_OUT)/sta.rpt"; exit 1; }
	@grep "^constraints.sdc:" $(UNIT_OUT)/sta.rpt || true
	@echo "ten worst paths: $(UNIT_OUT)/sta.rpt"
	@syn/slack.sh $(UNIT_OUT)/sta.rpt

# Port budgets of the units laid out alone (syn/budgets.tcl), from the reduced build
# synthesized with its units kept as modules. Run again after a change of timing. The
# budgets share the slack of each path, also a negative one, so this synthesis is not
# held to the slack check of make synth.
.PHONY: budgets
budgets:
	@mkdir -p $(OUT)/budgets/reduced
	@echo "synth reduced, units kept as modules: $(OUT)/budgets/reduced/synth.log"
	@$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WB_BUILD=reduced WB_HIER=1 \
	  WORK_HOME=$(CURDIR)/$(OUT)/budgets/reduced synth > $(OUT)/budgets/reduced/synth.log 2>&1 || \
	  { echo "synth reduced: failed"; exit 1; }
	@syn/cells.sh $(OUT)/budgets/reduced/reports/asap7/wb_top_reduced/base/synth_stat.txt
	@WB_NETLIST=$(OUT)/budgets/reduced/results/asap7/wb_top_reduced/base/1_2_yosys.v \
	  WB_SDC=syn/constraints.sdc WB_RTL=$(CURDIR)/rtl WB_BUDGETS=syn/budgets.tcl \
	  sta -no_init -no_splash -exit syn/budget.tcl > $(OUT)/budgets/budget.log 2>&1 || \
	  { echo "budgets failed: $(OUT)/budgets/budget.log"; exit 1; }
	@echo "budgets of $$(grep -c '^budget' syn/budgets.tcl) ports: syn/budgets.tcl"

# The reduced build is laid out whole under CELL_LIMIT cells and unit by unit at or
# over it. Sources are copied first, so edits made during the run do not reach it.
pnr:
	@rm -rf $(PNR_OUT) && mkdir -p $(PNR_OUT)/src $(PNR_OUT)/wb_top && cp -rp rtl syn $(PNR_OUT)/src/
	@echo "synth reduced: $(PNR_OUT)/wb_top/pnr.log"
	@$(ORFS) DESIGN_CONFIG=$(CURDIR)/$(PNR_OUT)/src/syn/config.mk WB_BUILD=reduced \
	  WORK_HOME=$(CURDIR)/$(PNR_OUT)/wb_top synth > $(PNR_OUT)/wb_top/pnr.log 2>&1
	@cells=$$(syn/cells.sh $(PNR_OUT)/wb_top/reports/asap7/wb_top_reduced/base/synth_stat.txt) || exit 1; \
	echo "reduced build $$cells"; \
	if [ "$${cells#cells: }" -lt $(CELL_LIMIT) ]; then designs=wb_top; else designs="$(PNR_UNITS)"; fi; \
	printf '%s\n' $$designs | xargs -P $(PNR_JOBS) -I{} $(MAKE) --no-print-directory pnr-route UNIT={} || true; \
	syn/pnr_report.sh $(PNR_OUT) $$designs

# one unit of the reduced build through the same flow and checks, e.g. make pnr-unit UNIT=wb_ras
pnr-unit:
	@rm -rf $(PNR_OUT)/src $(PNR_OUT)/$(UNIT) && mkdir -p $(PNR_OUT)/src && cp -rp rtl syn $(PNR_OUT)/src/
	@$(MAKE) --no-print-directory pnr-route
	@syn/pnr_report.sh $(PNR_OUT) $(UNIT)

pnr-route:
	@mkdir -p $(PNR_OUT)/$(UNIT)
	@echo "pnr $(UNIT) reduced: $(PNR_OUT)/$(UNIT)/pnr.log"
	@$(PNR_ORFS) route >> $(PNR_OUT)/$(UNIT)/pnr.log 2>&1
	@$(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/$(PNR_OUT)/src/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check \
	  >> $(PNR_OUT)/$(UNIT)/pnr.log 2>&1

# Start from X in Icarus and the smoke test on the netlist that make pnr laid out. Laid
# out whole, that is the reduced build's own netlist. Laid out unit by unit, it is the
# netlists of the units joined by the glue of wb_top, which is synthesized for this
# with the units as black boxes (the parameters of the units' instances are dropped,
# because each unit was synthesized with them). Without a make pnr, the reduced build
# is synthesized.
GATE_OUT := $(OUT)/gate
gate:
	@set -e; mkdir -p $(GATE_OUT); \
	whole=$(PNR_OUT)/wb_top/results/asap7/wb_top_reduced/base/1_2_yosys.v; \
	if [ -f $(PNR_OUT)/wb_top/logs/asap7/wb_top_reduced/base/pnr_check.log ]; then \
	  netlist=$$whole; \
	elif [ -f $$whole ]; then \
	  netlist=$(GATE_OUT)/wb_top_units.v; boxes=""; units=""; \
	  for unit in $(PNR_UNITS); do \
	    file=$(PNR_OUT)/$$unit/results/asap7/$${unit}_reduced/base/1_2_yosys.v; \
	    [ -f $$file ] || { echo "gate: no netlist of $$unit in $(PNR_OUT)"; exit 1; }; \
	    boxes="$$boxes --blackboxed-module $$unit"; units="$$units $$file"; \
	  done; \
	  TMPDIR=/tmp yosys -q -l $(GATE_OUT)/glue.log -p "read_slang -DSYNTHESIS -f rtl/wb_reduced.f \
	    --top wb_top $$boxes; synth -top wb_top; write_verilog -noattr $(GATE_OUT)/glue.v" > /dev/null; \
	  awk '/^  wb_[a-z_]+ #\($$/ { unit = $$1; skip = 1; next } \
	    skip && /^  \) / { sub(/^  \)/, "  " unit); skip = 0; print; next } !skip' \
	    $(GATE_OUT)/glue.v | cat - $$units > $$netlist; \
	  echo "gate: units of $(PNR_OUT) joined by the glue of wb_top"; \
	else \
	  netlist=$(SYN_OUT)/reduced/results/asap7/wb_top_reduced/base/1_2_yosys.v; \
	  if [ ! -f $$netlist ]; then \
	    mkdir -p $(SYN_OUT)/reduced; \
	    echo "synth reduced: $(SYN_OUT)/reduced/synth.log"; \
	    $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WB_BUILD=reduced \
	      WORK_HOME=$(CURDIR)/$(SYN_OUT)/reduced synth > $(SYN_OUT)/reduced/synth.log 2>&1; \
	  fi; \
	fi; \
	dv/gate/run.sh $$netlist $(GATE_OUT)

# T4 bit-flip campaign on the full build, T4_FLIPS flips per seed, T4_JOBS seeds at a time
T4_SEEDS ?= 1 2 3 4 5 6 7 8 9 10
T4_FLIPS ?= 200
T4_OUT   := $(OUT)/t4
T4_JOBS  ?= 4

# Built like the test image, so after make test the compiler cache holds every object. A
# seed fails on its exit status or a missing T4 line, and the campaign below 99% of all flips.
# The percentage has one decimal, which gives back the exact count of a seed below 1,000 flips.
t4:
	@rm -rf $(T4_OUT)/seed* && mkdir -p $(T4_OUT)
	@root=$(CURDIR); source scripts/verilator_env.sh; \
	  verilate tb -f rtl/wb_full.f -f dv/tb/tb.f --top-module tb_top -Mdir $(T4_OUT)/full \
	  > $(T4_OUT)/build.log 2>&1 || { echo "t4: build failed, $(T4_OUT)/build.log"; exit 1; }
	@printf '%s\n' $(T4_SEEDS) | xargs -P $(T4_JOBS) -I{} sh -c '$(T4_OUT)/full/Vtb_top +TEST=flip_campaign \
	  +FLIPS=$(T4_FLIPS) +verilator+rand+reset+2 +verilator+seed+{} +verilator+coverage+file+$(T4_OUT)/seed{}.dat \
	  > $(T4_OUT)/seed{}.log 2>&1; echo $$? > $(T4_OUT)/seed{}.status'
	@for s in $(T4_SEEDS); do \
	  echo "seed $$s status $$(cat $(T4_OUT)/seed$$s.status 2>/dev/null || echo none)"; \
	  grep -a -h -m 1 "^MEASURE T4" $(T4_OUT)/seed$$s.log; \
	done | awk -v flips=$(T4_FLIPS) -v out=$(T4_OUT) ' \
	  /^seed/ { seed = $$2; seeds[seed] = 1; if ($$4 != "0") { print "seed " seed ": exit " $$4 ", " out "/seed" seed ".log"; bad = 1 } } \
	  /^MEASURE T4/ { print "seed " seed ": " $$0; measured[seed] = 1; \
	    if ($$5 != flips) { print "seed " seed ": " $$5 " flips, not " flips; bad = 1 } \
	    good += int($$3 * $$5 / 100 + 0.5); n += $$5 } \
	  END { for (s in seeds) if (!(s in measured)) { print "seed " s ": no T4 line"; bad = 1 } \
	    if (n > 0) printf "T4: %d of %d flips correct or machine-checked (%.1f%%)\n", good, n, 100 * good / n; \
	    if (n == 0) { print "T4: no flips measured"; bad = 1 } \
	    else if (good * 100 < n * 99) { print "T4: below 99% of the flips"; bad = 1 } \
	    exit bad }'

# every proof of dv/formal, side by side, fifteen minutes each at most
FORMAL_OUT    := $(OUT)/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
.PHONY: $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@fail=0; for p in $(FORMAL_PROOFS); do \
	  cat $(FORMAL_OUT)/$$p.result; \
	  grep -q ": PASS" $(FORMAL_OUT)/$$p.result || fail=1; \
	done; exit $$fail

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@rm -rf $(FORMAL_OUT)/$* $(FORMAL_OUT)/$*.result
	@start=$$(date +%s); \
	(cd dv/formal && TMPDIR=/tmp timeout 900 sby -f $*.sby -d $(CURDIR)/$(FORMAL_OUT)/$* > /dev/null 2>&1); \
	if [ -f $(FORMAL_OUT)/$*/PASS ]; then result=PASS; else result=FAIL; fi; \
	echo "formal $*: $$result in $$(( $$(date +%s) - start )) s, $(FORMAL_OUT)/$*/logfile.txt" > $(FORMAL_OUT)/$*.result

clean:
	rm -rf $(OUT)
