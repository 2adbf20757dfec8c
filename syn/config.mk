# ORFS configuration shared by every Seablite-DPD synthesis and layout run.
# SBD_ROOT, SBD_TOP and SBD_SOURCES come from the project Makefile.
export PLATFORM            = asap7
export DESIGN_NAME         = $(SBD_TOP)
export DESIGN_NICKNAME     = $(SBD_TOP)
export VERILOG_FILES       = $(SBD_SOURCES)
export VERILOG_INCLUDE_DIRS = $(SBD_ROOT)/rtl
export VERILOG_DEFINES     = -DSBD_ASAP7_MACROS
export SDC_FILE            = $(SBD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION    = 40
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
