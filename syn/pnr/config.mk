# Layout of the reduced build (cmb_pnr_top) in the OpenROAD flow on ASAP7.
# The netlist comes from synthesis (SYNTH_NETLIST_FILES, set by the caller).

export PLATFORM        = asap7
export DESIGN_NAME     = cmb_pnr_top
export DESIGN_NICKNAME = cmb_pnr

PNR_SETTINGS := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SDC_FILE = $(PNR_SETTINGS)cmb_pnr.sdc

# Platform macros behind the RAM wrappers
PNR_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The macros have one Liberty view, used at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The 2,048-word macro is 167 um tall, which sets the die height.
export DIE_AREA          = 0 0 280 280
export CORE_AREA         = 5 5 275 275
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS)macros.tcl

# Sign-off asks for 20 ps of hold slack at both corners. The flow repairs hold
# to 30 ps on global-route parasitics, because the routed parasitics take a few
# ps of it back (a repair to 20 ps once ended at 17.7 ps).
export SIGNOFF_HOLD_MARGIN = 20
export HOLD_SLACK_MARGIN   = 30
