# Gate-level checks of the synthesized builds, included by the Makefile

GATE_SIM ?= poppy sim --stop-after-errors 1000
GATE_BUILDS ?= tbl_endpoint tbl_switch_port
GATE_DIR ?= $(BUILD_DIR)/gate
GATE_THREADS ?= 2
GATE_TESTS := dv/gate/tests.txt
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TIME ?= /usr/bin/time

# Named through a variable of its own, so that make -n prints the checks
# rather than running them
GATE_MAKE := $(MAKE)

# Cell models without their specify blocks, so that every cell switches at
# once on its clock edge. The netlist is timed by synthesis and layout, not here.
GATE_MODELS = -nospecify $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
  $(GATE_CELL_DIR)/empty.v

.PHONY: gate gate-build

# Run the checks of every build, then fail if any one failed
gate:
	@mkdir -p $(GATE_DIR); rm -f $(GATE_DIR)/verdict.txt
	@failed=""; for top in $(GATE_BUILDS); do \
	  $(GATE_MAKE) --no-print-directory gate-build GATE_TOP=$$top || failed="$$failed $$top"; \
	done; \
	if [ -z "$$failed" ]; then echo "gate: PASS" > $(GATE_DIR)/verdict.txt; \
	else echo "gate: FAILED:$$failed" > $(GATE_DIR)/verdict.txt; fi; \
	cat $(GATE_DIR)/verdict.txt; test -z "$$failed"

# Simulate each row of the build from dv/gate/tests.txt on its netlist
# Every row starts from unknown values in four states, and must end with exit
# status 0 and its PASS line, with no error or missed figure in its log.
gate-build:
	@set -e; top=$(GATE_TOP); out=$(abspath $(GATE_DIR))/$$top; \
	netlist=$(SYNTH_DIR)/$$top/$$top.v; \
	test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }; \
	test -x $(GATE_TIME) || { echo "gate: $(GATE_TIME) not found"; exit 1; }; \
	test -s $$netlist || { echo "gate: $$top FAILED, no netlist $$netlist (run make synth first)"; exit 1; }; \
	test "$$(cat $(SYNTH_DIR)/$$top/status 2>/dev/null)" = 0 || \
	  { echo "gate: $$top FAILED, the synthesis that wrote $$netlist did not pass"; exit 1; }; \
	for model in $(filter %.v,$(GATE_MODELS)); do test -f $$model || \
	  { echo "gate: $$top FAILED, cell model $$model is missing"; exit 1; }; done; \
	rows=$$(awk -v t=$$top '!/^#/ && $$1 == t' $(GATE_TESTS) | wc -l); \
	test $$rows -gt 0 || { echo "gate: $$top FAILED, no row in $(GATE_TESTS)"; exit 1; }; \
	rm -rf $$out; mkdir -p $$out; failed=0; \
	while read -r build name files bench limit options; do \
	  case "$$build" in "$$top") ;; *) continue;; esac; \
	  log=$$out/$$name.log; \
	  echo "gate: $$top $$name on $$netlist, wall limit $$limit s"; \
	  status=0; $(GATE_TIME) -f "%e %M" -o $$out/$$name.time \
	    timeout --kill-after=30 $$limit $(GATE_SIM) --top $$bench $(GATE_MODELS) -f $$files $$netlist \
	    --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) --seed 1 $$options \
	    < /dev/null > $$log 2>&1 || status=$$?; \
	  seconds=$$(awk 'END { print $$1 }' $$out/$$name.time 2>/dev/null); \
	  memory=$$(awk 'END { printf "%d", $$2 / 1024 }' $$out/$$name.time 2>/dev/null); \
	  verdict=PASS; \
	  if [ $$status = 124 ] || [ $$status = 137 ]; then verdict="FAILED, stopped at the wall limit of $$limit s or killed"; \
	  elif [ $$status != 0 ]; then verdict="FAILED, exit status $$status"; \
	  elif ! grep -Eq '^[^ ]+: PASS *$$' $$log; then verdict="FAILED, no PASS line"; \
	  elif grep -Eq '^ERROR|%Error|Assertion failed|: FAIL\b' $$log; then verdict="FAILED, errors in the log"; \
	  elif grep -Eq '^FIGURE .*: *MISS\b' $$log; then verdict="FAILED, a figure missed its target"; fi; \
	  grep '^FIGURE' $$log | sed "s/^/gate: $$top $$name: /" || true; \
	  echo "gate: $$top $$name $$verdict, $$seconds s, $$memory MB at $(GATE_THREADS) threads ($$log)"; \
	  echo "$$name $$verdict, $$seconds s, $$memory MB" >> $$out/results.txt; \
	  test "$$verdict" = PASS || failed=1; \
	done < $(GATE_TESTS); \
	test $$failed = 0
