# Bit-true model: its self-checks and the emulator trace for the double-precision check.
MODEL_CXX := g++ -O2 -std=c++17 -Wall -Wextra -Itb/model
MODEL_SRC := tb/model/kudu_model.cpp tb/model/kudu_model.h

$(BUILD)/model/test_model: tb/model/test_model.cpp $(MODEL_SRC)
	@mkdir -p $(@D)
	$(MODEL_CXX) -o $@ tb/model/test_model.cpp tb/model/kudu_model.cpp

$(BUILD)/model/emu_trace: tb/model/emu_trace.cpp $(MODEL_SRC)
	@mkdir -p $(@D)
	$(MODEL_CXX) -o $@ tb/model/emu_trace.cpp tb/model/kudu_model.cpp

RUNS += model_selfcheck
model_selfcheck_DEPS = $(BUILD)/model/test_model
model_selfcheck_CMD = $(BUILD)/model/test_model

RUNS += model_dp
model_dp_DEPS = $(BUILD)/model/emu_trace tb/dp/dp_check.py
model_dp_CMD = $(BUILD)/model/emu_trace $(BUILD)/model/emu_model.trace && python3 tb/dp/dp_check.py $(BUILD)/model/emu_model.trace
