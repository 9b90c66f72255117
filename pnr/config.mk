# Amidships-MCU on ASAP7 under the OpenROAD flow scripts, the whole chip in one run
# PNR_NETLIST names the netlist from synthesis and PNR_SOURCE the repository root.
export PLATFORM        = asap7
export DESIGN_NAME     = ams_top
export DESIGN_NICKNAME = ams_top

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SOURCE)/syn/ams_top.sdc

# TCM macros, the same Liberty view at both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fakeram.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and macro placement
# The twelve macros are placed by the flow's macro placer, each with a halo
# of 2 um on every side.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# Hold repair aims at 20 ps above zero, at both corners
export HOLD_SLACK_MARGIN = 20

export PRE_FLOORPLAN_TCL     = $(PNR_SOURCE)/pnr/before_place.tcl
export POST_FLOORPLAN_TCL    = $(PNR_SOURCE)/pnr/after_floorplan.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SOURCE)/pnr/corner_report.tcl
