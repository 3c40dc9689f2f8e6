# OpenROAD flow settings for axi4_checker on ASAP7 (stock flow: make -f $FLOW_HOME/Makefile
# DESIGN_CONFIG=<this file>). Two corners; at the defaults (HIST_DEPTH 64, 256-bit entries) the
# history ring is one fakeram7_64x256 macro.
export PLATFORM            = asap7
export DESIGN_NAME         = axi4_checker
export DESIGN_NICKNAME     = axi4_checker

export FLOW_DIR_PROJECT    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES       = $(addprefix $(FLOW_DIR_PROJECT)../rtl/,$(shell grep -v '^\s*\#' $(FLOW_DIR_PROJECT)../rtl/axi4_checker.f))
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

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORE_UTILIZATION    = 40
export MACRO_PLACE_HALO    = 2 2
export PLACE_DENSITY       = 0.55

# Hold repair aims 20 ps above zero, as for survey_probe: the macro's 50 ps hold time at BC
# meets a clock that routing delays further than the repair stage saw.
export HOLD_SLACK_MARGIN   = 20
