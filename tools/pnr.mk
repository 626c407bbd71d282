# Layout of the units with the house synthesis, place and route and
# equivalence tools, included by the Makefile

LAYOUT_EXE ?= $(shell command -v laypnr)
EQUIV ?= eqcheck
PNR_DIR ?= $(BUILD_DIR)/pnr
# Units run side by side, two cores each, one at a time on a machine of
# fewer than four cores
PNR_JOBS ?= $(shell n=$$(nproc); echo $$(( n >= 4 ? n / 2 : 1 )))
PNR_CORES ?= $(shell n=$$(nproc); echo $$(( n / $(PNR_JOBS) > 0 ? n / $(PNR_JOBS) : 1 )))
# Stage layouts are removed once a unit is checked, keeping its final layout,
# netlist and reports, since a large unit leaves several GB of them
PNR_KEEP_STAGES ?= no
# Flow variables that hold the design, its constraints, corners and checks,
# which no row may change, and the least hold margin a row may ask for
PNR_FIXED_SETTINGS = PLATFORM DESIGN_NAME DESIGN_NICKNAME VERILOG_FILES SYNTH_NETLIST_FILES \
  SDC_FILE CORE_UTILIZATION CORNER CORNERS WC_LIB_FILES BC_LIB_FILES ADDITIONAL_LIBS \
  ADDITIONAL_LEFS POST_CTS_TCL PNR_SETTINGS
PNR_HOLD_MARGIN = 20
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(PNR_MACRO_LIBS)
PNR_MACRO_LIBS = $(addprefix $(PNR_LIB_DIR)/,fakeram7_256x256.lib fakeram7_64x256.lib \
  fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)

# The flow's make is named through a variable of its own, so that make -n
# prints the unit recipe rather than running it
PNR_FLOW_MAKE := $(MAKE)

.PHONY: pnr pnr-unit

# Lay out every unit of syn/pnr/units.txt, then check the reports
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(LAYOUT_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time, $(PNR_CORES) cores each"
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT={} PNR_CORES=$(PNR_CORES) || true
	@# Run the gate-level checks of both builds, whose verdict counts at the end
	@$(GATE_MAKE) --no-print-directory gate || true
	$(PYTHON) syn/pnr/report.py --dir $(PNR_DIR) --units syn/pnr/units.txt
	@grep -qx "gate: PASS" $(GATE_DIR)/verdict.txt 2>/dev/null || \
	  { echo "pnr: FAILED, the gate-level checks did not pass (see $(GATE_DIR))"; exit 1; }

# One unit: synthesis, the stock flow, timing per corner and equivalence
# The unit's row gives its build, module, utilization and parameter values,
# which go to synthesis and to the equivalence reference alike. A module of
# syn/pnr (a unit tied as its build ties it) is read after the build's files.
# A word effort=LEVEL in the row sets the synthesis effort, medium if none,
# a word cts=balanced builds the clock tree for equal latencies rather than
# for slack, and a word flow.NAME=VALUE sets the flow variable NAME for that
# unit alone (a comma in VALUE stands for a space).
pnr-unit:
	@set -e; unit=$(PNR_UNIT); out=$(abspath $(PNR_DIR))/$$unit; \
	row=$$(awk -v u=$$unit '!/^#/ && $$1 == u' syn/pnr/units.txt); \
	test -n "$$row" || { echo "pnr: $$unit is not in syn/pnr/units.txt"; exit 1; }; \
	set -- $$row; build=$$2; module=$$3; utilization=$$4; shift 4; \
	effort=medium; parameters=; settings=; for word in "$$@"; do case $$word in \
	  effort=*) effort=$${word#effort=};; \
	  cts=balanced) settings="$$settings flow.CTS_ARGS=-no_timing";; \
	  cts=*) echo "pnr: $$unit: unknown clock tree style $$word"; exit 1;; \
	  flow.*=*) name=$${word#flow.}; name=$${name%%=*}; \
	    case " $(PNR_FIXED_SETTINGS) " in *" $$name "*) \
	      echo "pnr: $$unit: $$name is set for every unit and may not be set by a row"; exit 1;; esac; \
	    if [ $$name = HOLD_SLACK_MARGIN ] && [ $${word#*=} -lt $(PNR_HOLD_MARGIN) ]; then \
	      echo "pnr: $$unit: a hold margin under $(PNR_HOLD_MARGIN) ps eases the hold repair"; exit 1; fi; \
	    settings="$$settings $$word";; \
	  *) parameters="$$parameters $$word";; esac; done; \
	test -f rtl/$$build.f -a -f syn/$$build.sdc || \
	  { echo "pnr: $$unit: no file list or constraints for $$build"; exit 1; }; \
	rm -rf $$out; mkdir -p $$out/eq/in; \
	echo "$$build $$module $$utilization effort=$$effort$$parameters$$settings" > $$out/unit.txt; \
	echo "$$row" > $$out/row.txt; \
	files=$$out/files.f; cp rtl/$$build.f $$files; \
	for word in $$settings; do word=$${word#flow.}; \
	  echo "export $${word%%=*} = $$(echo $${word#*=} | tr , ' ')"; done > $$out/settings.mk; \
	test ! -f syn/pnr/$$module.v || echo syn/pnr/$$module.v >> $$files; \
	step() { now=$$(date +%s); \
	  test -z "$$step_name" || echo "$$step_name $$((now - step_start))" >> $$out/times.txt; \
	  step_name="$$1"; step_start=$$now; test -z "$$1" || echo "pnr: $$unit: $$1"; }; \
	step_name=; step synthesis; \
	SYNTH_EFFORT=$$effort $(SYNTH) tools/synth.tcl $$module $$files syn/$$build.sdc $$out/syn \
	  $(PNR_CORES) $$parameters > $$out/synth.log 2>&1; \
	flow="$(PNR_FLOW_MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$$out/flow \
	  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) \
	  PNR_MODULE=$$module PNR_NETLIST=$$out/syn/$$module.v \
	  PNR_SDC=$(CURDIR)/syn/$$build.sdc PNR_UTILIZATION=$$utilization \
	  PNR_SETTINGS=$$out/settings.mk"; \
	step "place and route"; \
	$$flow > $$out/flow.log 2>&1; \
	step "timing per corner"; \
	$$flow run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl > $$out/corners.log 2>&1; \
	step "equivalence of the routed netlist"; \
	$(SYNTH) ref --top $$module $$(for p in $$parameters; do echo "-G $$p"; done) \
	  -o $$out/eq/in/ref.v $(addprefix --lib ,$(PNR_MACRO_LIBS)) \
	  -f $$files > $$out/eq/ref.log 2>&1; \
	cp $$out/flow/results/asap7/$$module/base/6_final.v $$out/eq/in/net.v; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$module'"; \
	  echo "verilog_design2_top: '$$module'"; \
	  echo "liberty_files: [$$(echo $(PNR_EQ_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: 1800"; } > $$out/eq/job.yaml; \
	status=0; (cd $$out/eq && $(EQUIV) --config job.yaml > eq.log 2>&1) || status=$$?; \
	if [ $$status = 0 ]; then echo "equivalence proved" > $$out/equivalence.txt; \
	else echo "equivalence not proved, exit status $$status" > $$out/equivalence.txt; fi; \
	if [ "$(PNR_KEEP_STAGES)" != yes ]; then \
	  results=$$out/flow/results/asap7/$$module/base; \
	  rm -f $$results/[1-5]_*.odb $$results/6_1_*.odb $$results/6_1_*.gds $$results/route.guide \
	    $$results/6_final.def $$results/6_final.spef; fi; \
	step ""; \
	cat $$out/equivalence.txt; \
	echo "pnr: $$unit: seconds per step at $(PNR_CORES) cores:" $$(tr '\n' ',' < $$out/times.txt)
