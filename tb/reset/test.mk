# kudu_llrf through kudu_tb_top across resets, with the top-level properties bound in and the
# model run over every tick: trig_i held high through a reset of 1 to 10 cycles in every phase,
# resets asserted or released around a rising edge of trig_i over idle and done (both dividers),
# and resets shorter than a cycle from random initial state. One bench, tb/reset/reset_bench.cpp.
RESET_BENCH_RTL := $(shell cat rtl/kudu_llrf.f) tb/top/kudu_tb_top.sv \
  flow/formal/kudu_formal_top_sva.sv flow/formal/kudu_formal_top_bind.sv \
  flow/formal/kudu_props_live.sv flow/formal/kudu_formal_live_bind.sv
RESET_BENCH_CPP := tb/reset/reset_bench.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/model/kudu_model.cpp

TESTS += reset_div500 reset_div128
reset_div500_TOP := kudu_tb_top
reset_div500_RTL := $(RESET_BENCH_RTL)
reset_div500_CPP := $(RESET_BENCH_CPP)
reset_div500_VFLAGS := -GSAMPLE_DIV=500 -GMAX_SAMPLES=4096
reset_div128_TOP := kudu_tb_top
reset_div128_RTL := $(RESET_BENCH_RTL)
reset_div128_CPP := $(RESET_BENCH_CPP)
reset_div128_VFLAGS := -GSAMPLE_DIV=128 -GMAX_SAMPLES=4096

RUNS += reset_trigger_div128
reset_trigger_div128_DEPS = $(BIN_reset_div128)
reset_trigger_div128_CMD = $(BIN_reset_div128) $(VRUN_ARGS) +verilator+seed+131 +seed=131 \
  +case=trigger_held +run=reset_trigger_div128

RUNS += reset_trigger_div500
reset_trigger_div500_DEPS = $(BIN_reset_div500)
reset_trigger_div500_CMD = $(BIN_reset_div500) $(VRUN_ARGS) +verilator+seed+132 +seed=132 \
  +case=trigger_held +run=reset_trigger_div500

RUNS += reset_trigger_edge_div128
reset_trigger_edge_div128_DEPS = $(BIN_reset_div128)
reset_trigger_edge_div128_CMD = $(BIN_reset_div128) $(VRUN_ARGS) +verilator+seed+134 +seed=134 \
  +case=trigger_edge +run=reset_trigger_edge_div128

RUNS += reset_trigger_edge_div500
reset_trigger_edge_div500_DEPS = $(BIN_reset_div500)
reset_trigger_edge_div500_CMD = $(BIN_reset_div500) $(VRUN_ARGS) +verilator+seed+135 +seed=135 \
  +case=trigger_edge +run=reset_trigger_edge_div500

# Several seeds inside the run: each scenario builds a fresh model from its own random state.
RUNS += reset_short
reset_short_DEPS = $(BIN_reset_div128)
reset_short_CMD = $(BIN_reset_div128) $(VRUN_ARGS) +verilator+seed+133 +seed=133 \
  +case=short_reset +run=reset_short
