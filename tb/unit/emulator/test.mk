# kudu_emulator (DATA_W 18, STATE_W 32) against kudu::Emulator, with the (A, B) of
# both pole forms from the model; the same binary writes the RTL trace for the
# double-precision check of tb/dp, which runs even when the binary fails so both
# verdicts show, and runs the MAX_SAMPLES decays of both forms. STATE_W is a build
# parameter of the test: -GSTATE_W for the RTL and TB_STATE_W for the model, always
# set together.
TESTS += tb_emulator
tb_emulator_TOP := kudu_emulator
tb_emulator_RTL := rtl/kudu_pkg.sv rtl/kudu_round_sat.sv rtl/kudu_mul.sv rtl/kudu_emulator.sv
tb_emulator_CPP := tb/unit/emulator/tb_emulator.cpp tb/model/kudu_model.cpp
tb_emulator_VFLAGS := -GDATA_W=18 -GSTATE_W=32 -CFLAGS -DTB_STATE_W=32
RUNS += unit_emulator
unit_emulator_DEPS = $(BIN_tb_emulator)
unit_emulator_CMD = $(BIN_tb_emulator) $(VRUN_ARGS) +verilator+seed+20
RUNS += unit_emulator_dp
unit_emulator_dp_DEPS = $(BIN_tb_emulator) tb/dp/dp_check.py
unit_emulator_dp_CMD = mkdir -p $(BUILD)/unit && rm -f $(BUILD)/unit/emu_rtl.trace $(BUILD)/unit/emu_rtl.failed && \
  { $(BIN_tb_emulator) $(VRUN_ARGS) +verilator+seed+21 +trace=$(BUILD)/unit/emu_rtl.trace || touch $(BUILD)/unit/emu_rtl.failed; } && \
  python3 tb/dp/dp_check.py $(BUILD)/unit/emu_rtl.trace && test ! -e $(BUILD)/unit/emu_rtl.failed
RUNS += unit_emulator_decay_exp
unit_emulator_decay_exp_DEPS = $(BIN_tb_emulator)
unit_emulator_decay_exp_CMD = $(BIN_tb_emulator) $(VRUN_ARGS) +verilator+seed+20 +decay_exp
RUNS += unit_emulator_decay_first
unit_emulator_decay_first_DEPS = $(BIN_tb_emulator)
unit_emulator_decay_first_CMD = $(BIN_tb_emulator) $(VRUN_ARGS) +verilator+seed+22 +decay_first

# The same pulses at STATE_W = 24, bit for bit against the model at that width.
TESTS += tb_emulator_w24
tb_emulator_w24_TOP := kudu_emulator
tb_emulator_w24_RTL := $(tb_emulator_RTL)
tb_emulator_w24_CPP := $(tb_emulator_CPP)
tb_emulator_w24_VFLAGS := -GDATA_W=18 -GSTATE_W=24 -CFLAGS -DTB_STATE_W=24
RUNS += unit_emulator_w24
unit_emulator_w24_DEPS = $(BIN_tb_emulator_w24)
unit_emulator_w24_CMD = $(BIN_tb_emulator_w24) $(VRUN_ARGS) +verilator+seed+20
