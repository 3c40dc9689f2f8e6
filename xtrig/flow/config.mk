# OpenROAD flow settings for xtrig_matrix on ASAP7 (stock flow: make -f $FLOW_HOME/Makefile
# DESIGN_CONFIG=<this file>). Default parameters: four ports, ports 2 and 3 on their own
# clocks; the event log is flops, so there is no macro. Two corners.
export PLATFORM            = asap7
export DESIGN_NAME         = xtrig_matrix
export DESIGN_NICKNAME     = xtrig_matrix

export FLOW_DIR_PROJECT    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES       = $(addprefix $(FLOW_DIR_PROJECT)../rtl/,$(shell grep -v '^\s*\#' $(FLOW_DIR_PROJECT)../rtl/xtrig_matrix.f))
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

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
