# bench_detune_est: kudu_detune_est on kudu_llrf's monitor port (kudu_llrf wrapped
# by kudu_tb_top), exact-pole emulator, decays from near full scale; both chains
# against their models, at SAMPLE_DIV = 128.
TESTS += bench_detune_est_bin
bench_detune_est_bin_TOP := kudu_tb_detune_est_bench
bench_detune_est_bin_RTL := $(shell cat rtl/kudu_llrf.f) \
  $(filter-out rtl/kudu_mul.sv rtl/kudu_round_sat.sv,$(shell cat rtl/kudu_detune_est.f)) \
  tb/top/kudu_tb_top.sv tb/bench/detune_est/kudu_tb_detune_est_bench.sv
bench_detune_est_bin_CPP := tb/bench/detune_est/bench_detune_est.cpp tb/top/axi_mem.cpp tb/top/host.cpp \
  tb/model/kudu_model.cpp tb/model/kudu_detune_est_model.cpp
bench_detune_est_bin_VFLAGS := -GSAMPLE_DIV=128 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/bench_detune_est_bin/V$(bench_detune_est_bin_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += bench_detune_est
bench_detune_est_DEPS = $(BIN_bench_detune_est_bin)
bench_detune_est_CMD = $(BIN_bench_detune_est_bin) $(VRUN_ARGS) +verilator+seed+73 +seed=73
# The same bench on a second fixed seed (memory latency, backpressure and the bench's draws).
RUNS += bench_detune_est_seed2
bench_detune_est_seed2_DEPS = $(BIN_bench_detune_est_bin)
bench_detune_est_seed2_CMD = $(BIN_bench_detune_est_bin) $(VRUN_ARGS) +verilator+seed+229 +seed=229
