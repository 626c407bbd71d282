# Layout of one unit on ASAP7 with the stock flow
# The module, its netlist, its constraints and its floorplan density come
# from the make target that runs the flow (PNR_MODULE, PNR_NETLIST, PNR_SDC,
# PNR_UTILIZATION).

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_MODULE)
export DESIGN_NICKNAME = $(PNR_MODULE)

# Synthesized netlist and constraints
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Floorplan
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Pins one track apart, since the units have wide row ports
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold with a margin at the fast corner, then again after the clock
# tree without the flow's cap on hold buffers
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl

# RAM macros
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
  fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, each with the macros' timing
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Settings of this unit alone, from the flow.NAME=VALUE words of its row
-include $(PNR_SETTINGS)
