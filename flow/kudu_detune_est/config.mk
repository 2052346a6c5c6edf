# OpenROAD flow settings for kudu_detune_est on ASAP7 (stock flow, run from a build folder).
export PLATFORM            = asap7
export DESIGN_NAME         = kudu_detune_est
export DESIGN_NICKNAME     = kudu_detune_est
KUDU_ROOT                 ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES       = $(addprefix $(KUDU_ROOT)/,$(shell cat $(KUDU_ROOT)/rtl/kudu_detune_est.f))
export SDC_FILE            = $(KUDU_ROOT)/flow/kudu_detune_est/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_DEFINES     = -DSYNTHESIS
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export SYNTH_MEMORY_MAX_BITS = 4096
