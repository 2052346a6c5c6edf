# kudu_detuning against kudu::Detuning.
TESTS += tb_detuning
tb_detuning_TOP := kudu_detuning
tb_detuning_RTL := rtl/kudu_pkg.sv rtl/kudu_detuning.sv
tb_detuning_CPP := tb/unit/detuning/tb_detuning.cpp tb/model/kudu_model.cpp
RUNS += unit_detuning
unit_detuning_DEPS = $(BIN_tb_detuning)
unit_detuning_CMD = $(BIN_tb_detuning) $(VRUN_ARGS) +verilator+seed+19
