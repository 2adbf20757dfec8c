# ORFS configuration shared by every Seablite-DPD synthesis and layout run.
# SBD_ROOT, SBD_TOP, SBD_SOURCES and SBD_PARAMS come from the project Makefile.
export PLATFORM            = asap7
export DESIGN_NAME         = $(SBD_TOP)
export DESIGN_NICKNAME     = $(SBD_TOP)
export VERILOG_FILES       = $(SBD_SOURCES)
export VERILOG_INCLUDE_DIRS = $(SBD_ROOT)/rtl
export VERILOG_DEFINES     = -DSBD_ASAP7_MACROS
export VERILOG_TOP_PARAMS  = $(SBD_PARAMS)
export SDC_FILE            = $(SBD_ROOT)/syn/constraint.sdc
export SBD_BUDGETS         = $(SBD_ROOT)/syn/budgets.txt

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

# Every macro the RAM wrappers can instantiate
export SBD_MACROS          = fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS     = $(foreach macro,$(SBD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(SBD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION    = 40
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# Slack per corner and unrouted nets for the layout summary
export POST_FINAL_REPORT_TCL = $(SBD_ROOT)/syn/final_checks.tcl
