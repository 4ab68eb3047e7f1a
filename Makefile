# Atwater-PTP build and test

TEST   ?=
SEED   ?=
HOPS   ?=
JOBS   ?= $(shell nproc)
BUILD  ?= build

RTL_FILES := $(shell cat rtl/atw.f dv/models.f)
SIZES     := default:4:4:16 small:2:1:8 large:8:4:64
VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/lint.vlt

.PHONY: all lint elab test model mutants clean

all: lint elab test

# Lint every shipped size with Verilator and slang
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
	@echo "lint: passed"

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s scripts/elab.ys
	@echo "elab: passed"

# Run one test (TEST=name) or every registered test
test:
	@TEST="$(TEST)" SEED="$(SEED)" HOPS="$(HOPS)" JOBS="$(JOBS)" BUILD="$(BUILD)" scripts/run_tests.sh

# Model-check the timestamp pairing rules
model:
	@scripts/run_model.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Run the mutants whose tests pass against a copy of the tree each
mutants:
	@scripts/mutants_run.py $(BUILD)/mutants
