# Synthesis of the shipped builds, included by the Makefile

SYNTH ?= gatesyn
SYNTH_BUILDS ?= tbl_endpoint tbl_switch_port
SYNTH_TOP ?= tbl_endpoint
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_OUT = $(SYNTH_DIR)/$(SYNTH_TOP)
SYNTH_THREADS ?= $(shell nproc)
SYNTH_REPORTS := results.rpt area.rpt cells.rpt macros.rpt endpoints.rpt \
  paths.rpt units.rpt unit_paths.rpt reset.rpt estimate.rpt design_rules.rpt

.PHONY: synth synth-build

# Synthesize and check every build, then fail if any one failed
synth:
	@failed=""; for top in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-build SYNTH_TOP=$$top || failed="$$failed $$top"; \
	done; \
	test -z "$$failed" || { echo "synth: FAILED:$$failed"; exit 1; }

# Run synthesis of one build, keep its exit status through the log pipe
synth-build:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_OUT)
	@rm -f $(SYNTH_OUT)/status $(addprefix $(SYNTH_OUT)/,$(SYNTH_REPORTS))
	@echo "synth: $(SYNTH_TOP) from rtl/$(SYNTH_TOP).f with syn/$(SYNTH_TOP).sdc"
	@start=$$(date +%s); \
	{ $(SYNTH) tools/synth.tcl $(SYNTH_TOP) rtl/$(SYNTH_TOP).f \
	    syn/$(SYNTH_TOP).sdc $(SYNTH_OUT) $(SYNTH_THREADS) 2>&1; \
	  echo $$? > $(SYNTH_OUT)/status; } | tee $(SYNTH_OUT)/synth.log; \
	echo "synth: $(SYNTH_TOP) took $$(( $$(date +%s) - start )) s at $(SYNTH_THREADS) threads"
	@status=$$(cat $(SYNTH_OUT)/status); test "$$status" = 0 || \
	  { echo "synth: $(SYNTH_TOP) FAILED, exit status $$status"; exit 1; }
	@# Check that every report is there and holds its figures
	@set -e; for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_OUT)/$$report || \
	    { echo "synth: $(SYNTH_TOP) FAILED, report $$report is missing or empty"; exit 1; }; \
	done
	@set -e; for field in cells registers area "worst slack"; do \
	  grep -Eq "^$$field -?[0-9.]+" $(SYNTH_OUT)/results.rpt || \
	    { echo "synth: $(SYNTH_TOP) FAILED, results.rpt has no figure for $$field"; exit 1; }; \
	done
	@set -e; for field in "net fanout" "asynchronous reset pins reached"; do \
	  grep -Eq "^$$field [0-9.]+$$" $(SYNTH_OUT)/reset.rpt || \
	    { echo "synth: $(SYNTH_TOP) FAILED, reset.rpt has no figure for $$field"; exit 1; }; \
	done
	@# Check that every unit has its figures and that the units add up to the design
	@awk 'NR > 1 && !($$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ && $$4 ~ /^[0-9]+$$/ && \
	    $$5 ~ /^[0-9.]+$$/) { print "synth: $(SYNTH_TOP) FAILED, units.rpt line " NR " is not complete"; bad = 1 } \
	  END { exit bad }' $(SYNTH_OUT)/units.rpt
	@cells=$$(sed -n 's/^cells //p' $(SYNTH_OUT)/results.rpt); \
	registers=$$(sed -n 's/^registers //p' $(SYNTH_OUT)/results.rpt); \
	awk -v cells="$$cells" -v registers="$$registers" '$$1 == "total" { found = 1; \
	    if ($$2 != registers || $$4 != cells) { print "synth: $(SYNTH_TOP) FAILED, units.rpt sums to " \
	      $$2 " registers and " $$4 " cells, results.rpt has " registers " and " cells; exit 1 } } \
	  END { if (!found) { print "synth: $(SYNTH_TOP) FAILED, units.rpt has no total"; exit 1 } }' \
	  $(SYNTH_OUT)/units.rpt
	@grep -q "^Endpoint .*, slack -\?[0-9.]*" $(SYNTH_OUT)/endpoints.rpt || \
	  { echo "synth: $(SYNTH_TOP) FAILED, no timed endpoint in endpoints.rpt"; exit 1; }
	@grep -q "^Note: \[FLOW-040\]" $(SYNTH_OUT)/synth.log || \
	  { echo "synth: $(SYNTH_TOP) FAILED, the layout estimate (FLOW-040) is missing"; exit 1; }
	@# Report a timing miss without hiding it
	@slack=$$(sed -n 's/^worst slack //p' $(SYNTH_OUT)/results.rpt); \
	estimate=$$(sed -n 's/^Note: \[FLOW-040\] //p' $(SYNTH_OUT)/synth.log | head -n 1); \
	echo "synth: $(SYNTH_TOP) estimate after layout: $$estimate"; \
	case "$$slack" in \
	  -*) echo "synth: $(SYNTH_TOP) TIMING MISSED, worst setup slack $$slack ps (units.rpt lists each unit)";; \
	  *) echo "synth: $(SYNTH_TOP) timing met, worst setup slack $$slack ps";; \
	esac
	@echo "synth: netlist and reports in $(SYNTH_OUT)"
