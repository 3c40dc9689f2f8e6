# OpenROAD flow settings for trace_comp on ASAP7 (stock flow: make -f $FLOW_HOME/Makefile
# DESIGN_CONFIG=<this file>). Two corners; at the defaults (RING_WORDS 1024, 128-bit words)
# the ring is four fakeram_256x128 macros.
export PLATFORM            = asap7
export DESIGN_NAME         = trace_comp
export DESIGN_NICKNAME     = trace_comp

export FLOW_DIR_PROJECT    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES       = $(addprefix $(FLOW_DIR_PROJECT)../rtl/,$(shell grep -v '^\s*\#' $(FLOW_DIR_PROJECT)../rtl/trace_comp.f))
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
