# kudu_ctrl_path at DATA_W = 18 against kudu::controller(), SAMPLE_DIV 128 timing.
TESTS += tb_ctrl_path
tb_ctrl_path_TOP := kudu_ctrl_path
tb_ctrl_path_RTL := rtl/kudu_pkg.sv rtl/kudu_round_sat.sv rtl/kudu_mul.sv rtl/kudu_cmul.sv rtl/kudu_ctrl_path.sv
tb_ctrl_path_CPP := tb/unit/ctrl/tb_ctrl_path.cpp tb/model/kudu_model.cpp
tb_ctrl_path_VFLAGS := -GDATA_W=18
RUNS += unit_ctrl
unit_ctrl_DEPS = $(BIN_tb_ctrl_path)
unit_ctrl_CMD = $(BIN_tb_ctrl_path) $(VRUN_ARGS) +verilator+seed+18
