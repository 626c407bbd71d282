# Layout of the units with the house synthesis, place and route and
# equivalence tools, included by the Makefile

LAYOUT_EXE ?= $(shell command -v laypnr)
EQUIV ?= eqcheck
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= $(shell nproc)
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(PNR_MACRO_LIBS)
PNR_MACRO_LIBS = $(addprefix $(PNR_LIB_DIR)/,fakeram7_256x256.lib fakeram7_64x256.lib \
  fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)

.PHONY: pnr pnr-unit

# Lay out every unit of syn/pnr/units.txt, then check the reports
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(LAYOUT_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || true; \
	done
	$(PYTHON) syn/pnr/report.py --dir $(PNR_DIR) --units syn/pnr/units.txt

# One unit: synthesis, the stock flow, timing per corner and equivalence
pnr-unit:
	@set -e; unit=$(PNR_UNIT); out=$(abspath $(PNR_DIR))/$$unit; \
	utilization=$$(awk -v u=$$unit '$$1 == u { print $$2 }' syn/pnr/units.txt); \
	test -n "$$utilization" || { echo "pnr: $$unit is not in syn/pnr/units.txt"; exit 1; }; \
	rm -rf $$out; mkdir -p $$out/eq/in; \
	echo "pnr: $$unit: synthesis"; \
	$(SYNTH) tools/synth.tcl $$unit rtl/tbl_endpoint.f syn/tbl_endpoint.sdc $$out/syn \
	  $(PNR_CORES) > $$out/synth.log 2>&1; \
	flow="$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$$out/flow \
	  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) PNR_ROOT=$(CURDIR) \
	  PNR_UNIT=$$unit PNR_NETLIST=$$out/syn/$$unit.v PNR_UTILIZATION=$$utilization"; \
	echo "pnr: $$unit: place and route"; \
	$$flow > $$out/flow.log 2>&1; \
	echo "pnr: $$unit: timing per corner"; \
	$$flow run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl > $$out/corners.log 2>&1; \
	echo "pnr: $$unit: equivalence of the routed netlist"; \
	$(SYNTH) ref --top $$unit -o $$out/eq/in/ref.v $(addprefix --lib ,$(PNR_MACRO_LIBS)) \
	  -f rtl/tbl_endpoint.f > $$out/eq/ref.log 2>&1; \
	cp $$out/flow/results/asap7/$$unit/base/6_final.v $$out/eq/in/net.v; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$$unit'"; \
	  echo "verilog_design2_top: '$$unit'"; \
	  echo "liberty_files: [$$(echo $(PNR_EQ_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: 1800"; } > $$out/eq/job.yaml; \
	status=0; (cd $$out/eq && $(EQUIV) --config job.yaml > eq.log 2>&1) || status=$$?; \
	if [ $$status = 0 ]; then echo "equivalence proved" > $$out/equivalence.txt; \
	else echo "equivalence not proved, exit status $$status" > $$out/equivalence.txt; fi; \
	cat $$out/equivalence.txt
