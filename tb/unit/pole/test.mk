# kudu_pole with the kudu_detuning that feeds it (as wired in kudu_llrf) against
# kudu::pole() and the hold rule of the model, SAMPLE_DIV 128 decision spacing.
TESTS += tb_pole
tb_pole_TOP := kudu_tb_pole
tb_pole_RTL := rtl/kudu_pkg.sv rtl/kudu_round_sat.sv rtl/kudu_detuning.sv rtl/kudu_pole.sv \
  tb/unit/pole/kudu_tb_pole.sv
tb_pole_CPP := tb/unit/pole/tb_pole.cpp tb/model/kudu_model.cpp
RUNS += unit_pole
unit_pole_DEPS = $(BIN_tb_pole)
unit_pole_CMD = $(BIN_tb_pole) $(VRUN_ARGS) +verilator+seed+23
