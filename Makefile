# Tablas-SUL build and test

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk

BUILDS := tbl_endpoint tbl_switch_port
RAM_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v \
  dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v dv/models/fakeregfile_32x46.v
BUILD_DIR := build
PYTHON ?= python3
RUMUR ?= rumur
MODEL_CC ?= cc -O2 -mcx16

export HOUSE_SIM_RUN HOUSE_SIM_LINT

.PHONY: all lint elab test coverage model mutants formal clean

all: lint elab test

# Lint every shipped build with both readers
lint:
	@set -e; for top in $(BUILDS); do \
	  echo "lint: verilator $$top"; \
	  verilator --lint-only -Wall -Irtl/include -f rtl/$$top.f $(RAM_MODELS) \
	    --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q -Irtl/include -f rtl/$$top.f $(RAM_MODELS) --top $$top; \
	done

# Structural checks on the whole design
elab:
	@set -e; for top in $(BUILDS); do \
	  echo "elab: $$top"; \
	  $(SYNTH_LINT) --top $$top $(foreach m,$(RAM_MODELS),--ours $(m)) \
	    -f rtl/$$top.f; \
	done

# Unit and top-level tests on fixed seeds
# The Verilator tests run on builds with line and branch coverage and leave their
# data in the build folder, for make coverage to report.
test:
	$(PYTHON) dv/run_tests.py --build $(BUILD_DIR)/tests

# Line and branch coverage of the last make test, and the test plan's cover points
coverage:
	$(PYTHON) dv/coverage/report.py --build $(BUILD_DIR)/tests --out $(BUILD_DIR)/coverage

# Protocol models, run outside CI
model:
	@set -e; mkdir -p $(BUILD_DIR)/model; for m in model/*.m; do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  $(RUMUR) --output $(BUILD_DIR)/model/$$name.c $$m; \
	  $(MODEL_CC) -o $(BUILD_DIR)/model/$$name $(BUILD_DIR)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD_DIR)/model/$$name; \
	done

# Formal proofs, each under its own time limit
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD_DIR)/formal

# Mutant campaign on the unit tests
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD_DIR)/mutants

clean:
	rm -rf $(BUILD_DIR)
