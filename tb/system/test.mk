# system_bench: every block chained at their pins (kudu_tb_system): eight probes into kudu_vsum,
# kudu_llrf, kudu_predistort, a klystron and the cavity in C++; kudu_lsq, kudu_detune_est and
# kudu_interlock on the monitor port, the trip on interlock_i; the bit-true models chained beside
# it, SAMPLE_DIV = 128. Scenario "chain": reset in operation, host rewrites, a field trip; "faults":
# a read stall, RRESP and BRESP aborts, a trip released by clear_i, a quench trip. Two seeds each.
system_uniq = $(if $(1),$(firstword $(1)) $(call system_uniq,$(filter-out $(firstword $(1)),$(1))))
SYSTEM_TOPS := kudu_llrf kudu_vsum kudu_predistort kudu_lsq kudu_detune_est kudu_interlock
TESTS += system_bench_bin
system_bench_bin_TOP := kudu_tb_system
system_bench_bin_RTL := $(call system_uniq,$(shell cat $(addprefix rtl/,$(addsuffix .f,$(SYSTEM_TOPS))))) \
  tb/top/kudu_tb_top.sv tb/system/kudu_tb_system.sv
system_bench_bin_CPP := tb/system/system_bench.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/model/kudu_model.cpp \
  tb/model/kudu_vsum_model.cpp tb/model/kudu_predistort_model.cpp tb/model/kudu_interlock_model.cpp \
  tb/model/kudu_lsq_model.cpp tb/model/kudu_detune_est_model.cpp
system_bench_bin_VFLAGS := -GSAMPLE_DIV=128 +incdir+tb/bench -CFLAGS -I$(CURDIR)/tb/bench
$(BUILD)/v/system_bench_bin/V$(system_bench_bin_TOP): tb/bench/llrf_bench.h tb/bench/bench_plant.h tb/bench/kudu_tb_llrf_ports.svh
RUNS += system_bench
system_bench_DEPS = $(BIN_system_bench_bin)
system_bench_CMD = $(BIN_system_bench_bin) $(VRUN_ARGS) +verilator+seed+131 +seed=131
RUNS += system_bench_seed2
system_bench_seed2_DEPS = $(BIN_system_bench_bin)
system_bench_seed2_CMD = $(BIN_system_bench_bin) $(VRUN_ARGS) +verilator+seed+239 +seed=239
RUNS += system_bench_faults
system_bench_faults_DEPS = $(BIN_system_bench_bin)
system_bench_faults_CMD = $(BIN_system_bench_bin) $(VRUN_ARGS) +verilator+seed+241 +seed=241 +scenario=faults
RUNS += system_bench_faults_seed2
system_bench_faults_seed2_DEPS = $(BIN_system_bench_bin)
system_bench_faults_seed2_CMD = $(BIN_system_bench_bin) $(VRUN_ARGS) +verilator+seed+251 +seed=251 +scenario=faults
