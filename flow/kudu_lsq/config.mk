# OpenROAD flow settings for kudu_lsq on ASAP7 (stock flow, run from a build folder).
export PLATFORM            = asap7
export DESIGN_NAME         = kudu_lsq
export DESIGN_NICKNAME     = kudu_lsq
KUDU_ROOT                 ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES       = $(addprefix $(KUDU_ROOT)/,$(shell cat $(KUDU_ROOT)/rtl/kudu_lsq.f))
export SDC_FILE            = $(KUDU_ROOT)/flow/kudu_lsq/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_DEFINES     = -DSYNTHESIS
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The result record is a wide port (1,768 bits): a lower utilization gives the
# die the perimeter its pins need.
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.50
export SYNTH_MEMORY_MAX_BITS = 4096
