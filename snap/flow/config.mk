# OpenROAD flow settings for snap_chain on ASAP7 (stock flow: make -f $FLOW_HOME/Makefile
# DESIGN_CONFIG=<this file>). Two corners; the layout top holds the controller and the 16
# segments of 64 bits at CHAIN_W 8; the 1,024-word snapshot memory is one fakeram_256x128.
export PLATFORM            = asap7
export DESIGN_NAME         = snap_chain
export DESIGN_NICKNAME     = snap_chain

export FLOW_DIR_PROJECT    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES       = $(addprefix $(FLOW_DIR_PROJECT)../rtl/,$(shell grep -v '^\s*\#' $(FLOW_DIR_PROJECT)../rtl/snap_chain.f))
export VERILOG_DEFINES     = -DSYNTHESIS
export SDC_FILE            = $(FLOW_DIR_PROJECT)constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 0

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib

export CORE_UTILIZATION    = 40
export MACRO_PLACE_HALO    = 2 2
export PLACE_DENSITY       = 0.55

# Hold repair aims 20 ps above zero, as for survey_probe: the macro's 50 ps hold time at BC
# meets a clock that routing delays further than the repair stage saw.
export HOLD_SLACK_MARGIN   = 20
