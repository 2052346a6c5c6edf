# kudu_detune_est against the bit-true model kudu_detune_est::Model, with the
# formal proof's properties bound in as concurrent SVA; and the
# model against a NumPy double-precision reference of its angle, log-magnitude
# and fit (the model writes a trace of random and corner samples and pulses).
TESTS += tb_detune_est
tb_detune_est_TOP := kudu_detune_est
tb_detune_est_RTL := $(shell cat rtl/kudu_detune_est.f) tb/unit/detune_est/kudu_tb_detune_est_props.sv
tb_detune_est_CPP := tb/unit/detune_est/tb_detune_est.cpp tb/model/kudu_detune_est_model.cpp
tb_detune_est_VFLAGS := -GDATA_W=18 -GMAX_SAMPLES=4096
RUNS += unit_detune_est
unit_detune_est_DEPS = $(BIN_tb_detune_est)
unit_detune_est_CMD = $(BIN_tb_detune_est) $(VRUN_ARGS) +verilator+seed+71 +seed=71

$(BUILD)/model/detune_est_trace: tb/unit/detune_est/model_trace.cpp tb/model/kudu_detune_est_model.cpp \
  tb/model/kudu_detune_est_model.h
	@mkdir -p $(@D)
	g++ -O2 -std=c++17 -Wall -Wextra -Itb/model -o $@ tb/unit/detune_est/model_trace.cpp \
	  tb/model/kudu_detune_est_model.cpp

RUNS += unit_detune_est_dp
unit_detune_est_dp_DEPS = $(BUILD)/model/detune_est_trace tb/unit/detune_est/dp_check.py
unit_detune_est_dp_CMD = $(BUILD)/model/detune_est_trace $(BUILD)/model/detune_est.trace 72 && \
  python3 tb/unit/detune_est/dp_check.py $(BUILD)/model/detune_est.trace
