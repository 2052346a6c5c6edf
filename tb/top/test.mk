# Top-level harness: kudu_tb_top (kudu_llrf) against the AXI4 memory model, the host model, the
# ADC and cavity models and the bit-true model. Each run is a case file, tests/cases/<case>.case,
# read at run time. Two builds: the default SAMPLE_DIV = 500 and a faster SAMPLE_DIV = 128 for
# the cases that do not need real time.
TOP_HARNESS_RTL := $(shell cat rtl/kudu_llrf.f) tb/top/kudu_tb_top.sv \
  flow/formal/kudu_formal_top_sva.sv flow/formal/kudu_formal_top_bind.sv \
  flow/formal/kudu_props_live.sv flow/formal/kudu_formal_live_bind.sv
TOP_HARNESS_CPP := tb/top/harness.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/top/scoreboard.cpp \
  tb/model/kudu_model.cpp
TOP_CASES := $(wildcard tests/cases/*.case tests/cases/*.params)

TESTS += top_div500 top_div128
top_div500_TOP := kudu_tb_top
top_div500_RTL := $(TOP_HARNESS_RTL)
top_div500_CPP := $(TOP_HARNESS_CPP)
top_div500_VFLAGS := -GSAMPLE_DIV=500 -GMAX_SAMPLES=4096
top_div128_TOP := kudu_tb_top
top_div128_RTL := $(TOP_HARNESS_RTL)
top_div128_CPP := $(TOP_HARNESS_CPP)
top_div128_VFLAGS := -GSAMPLE_DIV=128 -GMAX_SAMPLES=4096

RUNS += top_closed_loop
top_closed_loop_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_closed_loop_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+101 +seed=101 +case=closed_loop

RUNS += top_back_to_back
top_back_to_back_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_back_to_back_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+102 +seed=102 +case=back_to_back

# The full MAX_SAMPLES pulse runs at the default SAMPLE_DIV, the rest at 128.
RUNS += top_lengths
top_lengths_DEPS = $(BIN_top_div128) $(BIN_top_div500) $(TOP_CASES)
top_lengths_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+103 +seed=103 +case=lengths_short \
  && $(BIN_top_div500) $(VRUN_ARGS) +verilator+seed+104 +seed=104 +case=lengths_full

RUNS += top_rewrites
top_rewrites_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_rewrites_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+105 +seed=105 +case=rewrites

# Read stalls are measured in microseconds, so at the default SAMPLE_DIV.
RUNS += top_stall
top_stall_DEPS = $(BIN_top_div500) $(TOP_CASES)
top_stall_CMD = $(BIN_top_div500) $(VRUN_ARGS) +verilator+seed+106 +seed=106 +case=stall

RUNS += top_errors
top_errors_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_errors_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+107 +seed=107 +case=errors

RUNS += top_saturation
top_saturation_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_saturation_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+108 +seed=108 +case=saturation

RUNS += top_reset
top_reset_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_reset_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+109 +seed=109 +case=reset

RUNS += top_exact_pole
top_exact_pole_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_exact_pole_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+110 +seed=110 +case=exact_pole

# The delays 0, 7 and 14 against a pipelined ADC model fed by an external cavity in the loop.
RUNS += top_adc_delay
top_adc_delay_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_adc_delay_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+111 +seed=111 +case=adc_delay

RUNS += top_emu_sat
top_emu_sat_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_emu_sat_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+112 +seed=112 +case=emu_sat

# A capture overflow at the last sample's push, seen in the drain after the normal end, at both
# SAMPLE_DIV builds.
RUNS += top_last_push
top_last_push_DEPS = $(BIN_top_div128) $(BIN_top_div500) $(TOP_CASES)
top_last_push_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+113 +seed=113 +case=last_push \
  && $(BIN_top_div500) $(VRUN_ARGS) +verilator+seed+114 +seed=114 +case=last_push

# Triggers during status and in the done cycle: counted in status_o, not in the frozen record.
RUNS += top_late_trigger
top_late_trigger_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_late_trigger_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+115 +seed=115 +case=late_trigger

# The interlock's force_zero after the normal end (drain, status, idle) and between pulses.
RUNS += top_interlock_idle
top_interlock_idle_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_interlock_idle_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+116 +seed=116 +case=interlock_idle

# Write stalls at the very edge of capture overflow, on both sides, with the last beat's take
# into the master's W stage well before its handshake on the bus.
RUNS += top_capture_edge
top_capture_edge_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_capture_edge_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+117 +seed=117 +case=capture_edge

# interlock_i held high across a trigger, released in the fetch, mid-pulse and between pulses,
# and on either side of the synchronizer's edge at the fetch's first cycle.
RUNS += top_interlock_trigger
top_interlock_trigger_DEPS = $(BIN_top_div128) $(TOP_CASES)
top_interlock_trigger_CMD = $(BIN_top_div128) $(VRUN_ARGS) +verilator+seed+118 +seed=118 +case=interlock_trigger
