# Layout of one unit on ASAP7, shared by every unit
# The caller gives PNR_TOP, PNR_NETLIST and PNR_SDC.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Slow and fast corners, with the RAM macros at both
PNR_MACROS = $(sort $(basename $(notdir $(wildcard \
  $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
# Register-file macros stand in pairs with their pin edges facing, and 2 um halos left knots of
# wires in the channel between them
export MACRO_PLACE_HALO = 4 4

# Hold repair works on estimated wires, and paths into the macros' data pins came out of
# detailed routing up to 11 ps short of hold, so repair keeps a margin
export HOLD_SLACK_MARGIN = 20

# Routing
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl
