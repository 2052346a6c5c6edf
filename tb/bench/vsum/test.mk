# bench_vsum: kudu_vsum in front of kudu_llrf (wrapped by kudu_tb_top), eight
# probes from one plant, both chains against their models, at SAMPLE_DIV = 128.
TESTS += bench_vsum_bin
bench_vsum_bin_TOP := kudu_tb_vsum_bench
bench_vsum_bin_RTL := $(shell cat rtl/kudu_llrf.f) $(filter-out rtl/kudu_mul.sv rtl/kudu_cmul.sv rtl/kudu_round_sat.sv \
  rtl/kudu_iq_detector.sv,$(shell cat rtl/kudu_vsum.f)) tb/top/kudu_tb_top.sv tb/bench/vsum/kudu_tb_vsum_bench.sv
bench_vsum_bin_CPP := tb/bench/vsum/bench_vsum.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/model/kudu_model.cpp \
  tb/model/kudu_vsum_model.cpp
bench_vsum_bin_VFLAGS := -GSAMPLE_DIV=128 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/bench_vsum_bin/V$(bench_vsum_bin_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += bench_vsum
bench_vsum_DEPS = $(BIN_bench_vsum_bin)
bench_vsum_CMD = $(BIN_bench_vsum_bin) $(VRUN_ARGS) +verilator+seed+61 +seed=61
# The same bench on a second fixed seed (memory latency, backpressure and the bench's draws).
RUNS += bench_vsum_seed2
bench_vsum_seed2_DEPS = $(BIN_bench_vsum_bin)
bench_vsum_seed2_CMD = $(BIN_bench_vsum_bin) $(VRUN_ARGS) +verilator+seed+211 +seed=211
