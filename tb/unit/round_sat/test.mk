# kudu_round_sat at each parameter set of the datapath, through one wrapper.
TESTS += tb_round_sat
tb_round_sat_TOP := kudu_tb_round_sat
tb_round_sat_RTL := rtl/kudu_round_sat.sv tb/unit/round_sat/kudu_tb_round_sat.sv
tb_round_sat_CPP := tb/unit/round_sat/tb_round_sat.cpp
RUNS += unit_round_sat
unit_round_sat_DEPS = $(BIN_tb_round_sat)
unit_round_sat_CMD = $(BIN_tb_round_sat) $(VRUN_ARGS) +verilator+seed+11
