# Atwater-PTP build and test

TEST   ?=
SEED   ?=
HOPS   ?=
ROWS   ?=
MUTANTS ?=
SEEDS  ?= 1
THREADS ?=
OPT_DESIGN ?=
JOBS   ?= $(shell nproc)
BUILD  ?= build

RTL_FILES := $(shell cat rtl/atw.f dv/models.f)
SIZES     := default:4:4:16 small:2:1:8 large:8:4:64
VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/lint.vlt

.PHONY: all lint elab test test-long model formal formal-long regress coverage mutants synth pnr gate clean

all: lint elab test

# Lint every shipped size with Verilator and slang, then check the Verible format
lint:
	@set -e; for size in $(SIZES); do \
	  name=$${size%%:*}; rest=$${size#*:}; \
	  np=$${rest%%:*}; rest=$${rest#*:}; nd=$${rest%%:*}; fd=$${rest#*:}; \
	  params="-GNUM_PORTS=$$np -GNUM_DOMAINS=$$nd -GFIFO_DEPTH=$$fd"; \
	  echo "lint: verilator $$name ($$np ports, $$nd domains, FIFO depth $$fd)"; \
	  $(VERILATOR_LINT) --top-module atw_ptp $$params $(RTL_FILES); \
	  echo "lint: slang $$name"; \
	  slang -q -Irtl --top atw_ptp -G NUM_PORTS=$$np -G NUM_DOMAINS=$$nd -G FIFO_DEPTH=$$fd \
	    -Werror $(RTL_FILES); \
	done
	@echo "lint: verible-verilog-format --verify on rtl/*.v"
	@bad=""; for file in rtl/*.v; do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$file > /dev/null 2>&1 || bad="$$bad $$file"; \
	done; \
	if [ -n "$$bad" ]; then echo "lint: not formatted with Verible:$$bad"; exit 1; fi
	@echo "lint: passed"

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p 'script scripts/elab.ys; tee -q -o $(BUILD)/elab/stat.txt stat'
	@echo "elab: passed"

# Run one test (TEST=name) or every registered test
test:
	@TEST="$(TEST)" SEED="$(SEED)" HOPS="$(HOPS)" JOBS="$(JOBS)" BUILD="$(BUILD)" \
	  THREADS="$(THREADS)" OPT_DESIGN="$(OPT_DESIGN)" scripts/run_tests.sh

# Run the long tests of dv/tests_long.list, which the suite leaves out
test-long:
	@LIST=dv/tests_long.list TEST="$(TEST)" SEED="$(SEED)" HOPS="$(HOPS)" JOBS="$(JOBS)" BUILD="$(BUILD)" \
	  THREADS="$(THREADS)" OPT_DESIGN="$(OPT_DESIGN)" TIMEOUT="$${TIMEOUT:-21600}" scripts/run_tests.sh

# Run every top-level test of dv/tests.list on SEEDS seeds of its own (not in CI)
regress:
	@SEEDS="$(SEEDS)" TEST="$(TEST)" JOBS="$(JOBS)" BUILD="$(BUILD)" \
	  THREADS="$(THREADS)" OPT_DESIGN="$(OPT_DESIGN)" scripts/run_tests.sh

# Run the suite once with line, branch and user coverage, merge and report (not in CI)
COV_BUILD = $(BUILD)/coverage
coverage:
	@mkdir -p $(COV_BUILD)/coverage && rm -f $(COV_BUILD)/coverage/*.dat
	@echo "coverage: dv/tests.list with --coverage-line --coverage-user in $(COV_BUILD)"
	@COVERAGE=1 JOBS="$(JOBS)" BUILD="$(COV_BUILD)" scripts/run_tests.sh; suite=$$?; \
	  runs=$$(grep -cvE '^[[:space:]]*(#|$$)' dv/tests.list); \
	  found=$$(ls $(COV_BUILD)/coverage | grep -c '\.dat$$'); \
	  echo "coverage: $$found coverage files for $$runs runs"; \
	  if [ "$$found" -ne "$$runs" ]; then echo "coverage: FAILED, a run wrote no coverage file"; exit 1; fi; \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/coverage/*.dat || exit 1; \
	  scripts/coverage_report.py --exclude dv/coverage_exclude.list $(COV_BUILD)/merged.dat \
	    > $(COV_BUILD)/report.txt; report=$$?; cat $(COV_BUILD)/report.txt; \
	  echo "coverage: report in $(COV_BUILD)/report.txt"; \
	  if [ $$suite -ne 0 ]; then echo "coverage: FAILED, the suite had failing tests"; fi; \
	  if [ $$report -ne 0 ]; then echo "coverage: FAILED, a unit or cover point misses its target"; fi; \
	  [ $$suite -eq 0 ] && [ $$report -eq 0 ]

# Model-check the timestamp pairing rules
model:
	@scripts/run_model.sh $(BUILD)/model

# Prove the unit invariants of dv/formal with SymbiYosys
formal:
	@BUILD="$(BUILD)" JOBS="$(JOBS)" scripts/run_formal.sh

# Prove the unit invariants that take too long for CI, at the product sizes
formal-long:
	@BUILD="$(BUILD)" JOBS="$(JOBS)" SBY_FILES="$(wildcard dv/formal/long/*.sby)" scripts/run_formal.sh

clean:
	rm -rf $(BUILD)

# Run every mutant against its test from one schemata build of the tree, and the
# miters of the rows marked equivalent
mutants:
	@JOBS=$(JOBS) ROWS="$(ROWS)" MUTANTS="$(MUTANTS)" \
	  scripts/mutants_run.py $(BUILD)

# Synthesize the default build for IHP SG13G2 and time it at the slow corner
SYNTH_WORK = $(abspath $(BUILD)/synth)
SYNTH_RESULTS = $(SYNTH_WORK)/results/ihp-sg13g2/atw_ptp/base
SYNTH_REPORTS = $(SYNTH_WORK)/reports/ihp-sg13g2/atw_ptp/base
synth:
	@mkdir -p $(SYNTH_WORK)
	@echo "synth: Yosys, log in $(SYNTH_WORK)/logs/ihp-sg13g2/atw_ptp/base/1_2_yosys.log"
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS) synth
	test -s $(SYNTH_RESULTS)/1_2_yosys.v
	test -s $(SYNTH_REPORTS)/synth_stat.txt
	@echo "synth: OpenSTA at the slow corner, log in $(SYNTH_REPORTS)/sta.log"
	SYN_DIR=$(CURDIR)/syn SYN_RESULTS=$(SYNTH_RESULTS) \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_REPORTS)/sta.log 2>&1
	@grep -v "^sta: worst setup slack" $(SYNTH_REPORTS)/sta.log
	@echo "synth: generic-gate size of each unit before ABC"
	SYN_RESULTS=$(SYNTH_RESULTS) SYN_REPORTS=$(SYNTH_REPORTS) \
	  yosys -q -l $(SYNTH_REPORTS)/size.log -c syn/size.tcl
	syn/size.py $(SYNTH_REPORTS) > $(SYNTH_REPORTS)/size.txt
	@cat $(SYNTH_REPORTS)/size.txt
	@echo "synth: mapped cells, flip-flops and macros of each unit"
	syn/units.py $(SYNTH_RESULTS)/1_2_yosys.v > $(SYNTH_REPORTS)/units.txt
	@cat $(SYNTH_REPORTS)/units.txt
	@grep "^sta: worst setup slack" $(SYNTH_REPORTS)/sta.log

# Lay out every unit of atw_ptp, or one (UNIT=<module>, SIZE=default, small or
# large), and report each (not in CI). A unit of more than 40,000 cells at the
# default size is laid out at the small size.
UNIT ?=
SIZE ?= default
PNR_UNITS = atw_regs atw_mon atw_arith atw_trace atw_clk atw_servo atw_io atw_bmca atw_sync \
  atw_pdelay atw_port
PNR_SMALL = atw_servo atw_io atw_bmca atw_sync atw_pdelay atw_port
PNR_AT_ONCE ?= 1
PNR_CORES = $(shell echo $$(( $(JOBS) / $(PNR_AT_ONCE) > 0 ? $(JOBS) / $(PNR_AT_ONCE) : 1 )))
PNR_WORK = $(abspath $(BUILD)/pnr)
pnr_size = $(if $(filter $(1),$(PNR_SMALL)),small,default)
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk UNIT=$(1) SIZE=$(2) \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(3) finish

pnr:
	@mkdir -p $(PNR_WORK)
ifneq ($(strip $(UNIT)),)
	@echo "pnr: $(UNIT) at size $(SIZE) on $(JOBS) cores, logs in $(PNR_WORK)/logs/ihp-sg13g2/$(UNIT)/$(SIZE)"
	$(call pnr_flow,$(UNIT),$(SIZE),$(JOBS))
	scripts/pnr_report.py --work $(PNR_WORK) $(UNIT):$(SIZE)
else
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_AT_ONCE) at once on $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -k -j $(PNR_AT_ONCE) $(addprefix pnr-unit-,$(PNR_UNITS)); \
	  flows=$$?; \
	  scripts/pnr_report.py --work $(PNR_WORK) $(foreach u,$(PNR_UNITS),$(u):$(call pnr_size,$(u))); \
	  report=$$?; \
	  if [ $$flows -ne 0 ]; then echo "pnr: FAILED, the flow stopped on a unit (see above)"; fi; \
	  [ $$flows -eq 0 ] && [ $$report -eq 0 ]
endif

# Run the flow of one unit into its own log
pnr-unit-%:
	@echo "pnr: $* at size $(call pnr_size,$*) started, log in $(PNR_WORK)/$*.log"
	@started=$$(date +%s); \
	  $(call pnr_flow,$*,$(call pnr_size,$*),$(PNR_CORES)) > $(PNR_WORK)/$*.log 2>&1; status=$$?; \
	  echo "pnr: $* flow ended with status $$status after $$(( ($$(date +%s) - started) / 60 )) min"; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(PNR_WORK)/$*.log; fi; \
	  exit $$status

# Synthesize the small build (2 ports, 1 domain, FIFO depth 8) and simulate
# its netlist: the reset check in Icarus, then one tb_top test in Verilator
GATE_TEST ?= passthrough
GATE_WORK = $(abspath $(BUILD)/gate/synth)
GATE_RESULTS = $(GATE_WORK)/results/ihp-sg13g2/atw_ptp/base
GATE_REPORTS = $(GATE_WORK)/reports/ihp-sg13g2/atw_ptp/base
gate:
	@mkdir -p $(GATE_WORK)
	@echo "gate: Yosys at 2/1/8, log in $(GATE_WORK)/logs/ihp-sg13g2/atw_ptp/base/1_2_yosys.log"
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config_small.mk \
	  WORK_HOME=$(GATE_WORK) NUM_CORES=$(JOBS) synth
	test -s $(GATE_RESULTS)/1_2_yosys.v
	test -s $(GATE_REPORTS)/synth_stat.txt
	@grep -m 1 "Chip area for top module" $(GATE_REPORTS)/synth_stat.txt || true
	@BUILD="$(BUILD)" JOBS="$(JOBS)" TEST="$(GATE_TEST)" SEED="$(or $(SEED),1)" \
	  GATE_RESULTS=$(GATE_RESULTS) scripts/run_gate.sh
	test -s $(BUILD)/gate/reset/reset.log
	test -s $(BUILD)/gate/reports/flat_stat.txt
	test -s $(BUILD)/gate/run/$(GATE_TEST).log
