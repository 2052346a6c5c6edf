# Bench run of kudu_predistort behind kudu_llrf, closed on the emulator through a
# C++ klystron model; both chains against their bit-true models. SAMPLE_DIV = 128.
bench_pd_uniq = $(if $(1),$(firstword $(1)) $(call bench_pd_uniq,$(filter-out $(firstword $(1)),$(1))))
TESTS += bench_predistort_top
bench_predistort_top_TOP := kudu_bench_predistort
bench_predistort_top_RTL := $(call bench_pd_uniq,$(shell cat rtl/kudu_llrf.f rtl/kudu_predistort.f)) \
  tb/top/kudu_tb_top.sv tb/bench/predistort/kudu_bench_predistort.sv
bench_predistort_top_CPP := tb/bench/predistort/bench_predistort.cpp tb/top/axi_mem.cpp tb/top/host.cpp \
  tb/model/kudu_model.cpp tb/model/kudu_predistort_model.cpp
bench_predistort_top_VFLAGS := -GSAMPLE_DIV=128 -GMAX_SAMPLES=4096 -GDEPTH=256 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/bench_predistort_top/V$(bench_predistort_top_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += bench_predistort
bench_predistort_DEPS = $(BIN_bench_predistort_top)
bench_predistort_CMD = $(BIN_bench_predistort_top) $(VRUN_ARGS) +verilator+seed+61 +seed=61
# The same bench on a second fixed seed (memory latency, backpressure and the bench's draws).
RUNS += bench_predistort_seed2
bench_predistort_seed2_DEPS = $(BIN_bench_predistort_top)
bench_predistort_seed2_CMD = $(BIN_bench_predistort_top) $(VRUN_ARGS) +verilator+seed+223 +seed=223
