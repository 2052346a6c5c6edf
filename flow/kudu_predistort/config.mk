# OpenROAD flow settings for kudu_predistort on ASAP7 (stock flow, run from a build folder).
export PLATFORM            = asap7
export DESIGN_NAME         = kudu_predistort
export DESIGN_NICKNAME     = kudu_predistort
KUDU_ROOT                 ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
# The macro's port view serves the RTL tools only; the flow takes the macro
# from its library and LEF.
export VERILOG_FILES       = $(addprefix $(KUDU_ROOT)/,$(filter-out %_macro_stub.sv,$(shell cat $(KUDU_ROOT)/rtl/kudu_predistort.f)))
export SDC_FILE            = $(KUDU_ROOT)/flow/kudu_predistort/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_DEFINES     = -DSYNTHESIS
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
# The two table banks are four one-port RAMs of 128 x 64 bits (an entry uses 36).
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO    = 2 2
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export SYNTH_MEMORY_MAX_BITS = 4096
