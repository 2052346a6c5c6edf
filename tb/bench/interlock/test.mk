# bench_interlock: kudu_interlock on kudu_llrf's monitor port (kudu_llrf wrapped
# by kudu_tb_top), its trip on interlock_i; both chains against their models,
# at SAMPLE_DIV = 128.
TESTS += bench_interlock_bin
bench_interlock_bin_TOP := kudu_tb_interlock_bench
bench_interlock_bin_RTL := $(shell cat rtl/kudu_llrf.f) $(filter-out rtl/kudu_mul.sv,$(shell cat rtl/kudu_interlock.f)) \
  tb/top/kudu_tb_top.sv tb/bench/interlock/kudu_tb_interlock_bench.sv
bench_interlock_bin_CPP := tb/bench/interlock/bench_interlock.cpp tb/top/axi_mem.cpp tb/top/host.cpp \
  tb/model/kudu_model.cpp tb/model/kudu_interlock_model.cpp
bench_interlock_bin_VFLAGS := -GSAMPLE_DIV=128 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/bench_interlock_bin/V$(bench_interlock_bin_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += bench_interlock
bench_interlock_DEPS = $(BIN_bench_interlock_bin)
bench_interlock_CMD = $(BIN_bench_interlock_bin) $(VRUN_ARGS) +verilator+seed+67 +seed=67
# The same bench on a second fixed seed (memory latency, backpressure and the bench's draws).
RUNS += bench_interlock_seed2
bench_interlock_seed2_DEPS = $(BIN_bench_interlock_bin)
bench_interlock_seed2_CMD = $(BIN_bench_interlock_bin) $(VRUN_ARGS) +verilator+seed+233 +seed=233
