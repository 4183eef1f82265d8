export PLATFORM = asap7
export DESIGN_NAME ?= bfec_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)

# A synthesized netlist comes in by SYNTH_NETLIST_FILES, so the sources are not read here.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))bfec.sdc

# CELLS AND CORNERS
# RVT cells only. WC (SS, 0.63 V, 100 C) is timed for setup and BC (FF, 0.77 V, 25 C) for hold.
export ASAP7_USE_VT = RVT
export CORNER = WC
export CORNERS = WC BC

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The fakeram GDS is empty, so its cells are allowed to be.
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
# A small hold margin at the fast corner covers the difference between the router's
# estimate and the extracted wires.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
