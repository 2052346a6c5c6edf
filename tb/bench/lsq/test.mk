# bench_lsq: kudu_lsq beside kudu_llrf (wrapped by kudu_tb_top) on its monitor
# port, both chains against their models at SAMPLE_DIV = 128; then Eq. (8)
# solved in double precision from the records (decay, then fill).
TESTS += bench_lsq_bin
bench_lsq_bin_TOP := kudu_tb_lsq_bench
bench_lsq_bin_RTL := $(shell cat rtl/kudu_llrf.f) $(filter-out rtl/kudu_mul.sv,$(shell cat rtl/kudu_lsq.f)) \
  tb/top/kudu_tb_top.sv tb/bench/lsq/kudu_tb_lsq_bench.sv
bench_lsq_bin_CPP := tb/bench/lsq/bench_lsq.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/model/kudu_model.cpp \
  tb/model/kudu_lsq_model.cpp
bench_lsq_bin_VFLAGS := -GSAMPLE_DIV=128 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/bench_lsq_bin/V$(bench_lsq_bin_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += bench_lsq
bench_lsq_DEPS = $(BIN_bench_lsq_bin) tb/bench/lsq/lsq_solve.py
bench_lsq_CMD = $(BIN_bench_lsq_bin) $(VRUN_ARGS) +verilator+seed+91 +seed=91 +out=$(BUILD)/bench_lsq.rec && \
  python3 tb/bench/lsq/lsq_solve.py $(BUILD)/bench_lsq.rec
# The same bench on a second fixed seed (memory latency, backpressure and the bench's draws).
RUNS += bench_lsq_seed2
bench_lsq_seed2_DEPS = $(BIN_bench_lsq_bin) tb/bench/lsq/lsq_solve.py
bench_lsq_seed2_CMD = $(BIN_bench_lsq_bin) $(VRUN_ARGS) +verilator+seed+227 +seed=227 +out=$(BUILD)/bench_lsq_seed2.rec && \
  python3 tb/bench/lsq/lsq_solve.py $(BUILD)/bench_lsq_seed2.rec
