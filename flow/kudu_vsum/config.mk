# OpenROAD flow settings for kudu_vsum on ASAP7 (stock flow, run from a build folder).
export PLATFORM            = asap7
export DESIGN_NAME         = kudu_vsum
export DESIGN_NICKNAME     = kudu_vsum
KUDU_ROOT                 ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES       = $(addprefix $(KUDU_ROOT)/,$(shell cat $(KUDU_ROOT)/rtl/kudu_vsum.f))
export SDC_FILE            = $(KUDU_ROOT)/flow/kudu_vsum/constraint.sdc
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
# Hold cell for the port paths. The inputs' -min 0 is taken at the ideal clock
# edge at the port, but the flops see that edge 180 to 323 ps later through the
# clock tree, so each input bit is padded by about that much in front of its
# loads. The platform's don't-use list (*xp*, kept to ease congestion) also
# removes the library's hold buffers; with BUFx2 alone, 11 to 13 ps each at the
# fast corner, the padding takes a quarter of the design's cells, past the
# resizer's limit of a fifth. HB4xp67, the hold buffer with the most delay per
# cell, is let through; HB1xp67 to HB3xp67 stay out (synthesis maps plain
# buffers onto HB1xp67), as does every other *xp* and *x1p* cell. The platform's
# settings, read after this file, set the list outright, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
                                 HB1xp67_ASAP7* HB2xp67_ASAP7* HB3xp67_ASAP7* \
                                 I*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* \
                                 X*xp*_ASAP7* SDF* ICG*
# Port buffering picks HB4xp67 once it is allowed; the ports keep the stock
# BUFx2, so the hold repair is the only step that places HB4xp67.
export BUFFER_PORTS_ARGS   = -buffer_cell BUFx2_ASAP7_75t_R
# A repair to zero slack leaves -0.3 ps on a port path when the saved database
# is timed again with its wires re-estimated; a 5 ps target keeps both
# figures positive.
export HOLD_SLACK_MARGIN   = 5
