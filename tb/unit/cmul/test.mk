# kudu_cmul at 18x18 and 17x19, through one wrapper.
TESTS += tb_cmul
tb_cmul_TOP := kudu_tb_cmul
tb_cmul_RTL := rtl/kudu_mul.sv rtl/kudu_cmul.sv tb/unit/cmul/kudu_tb_cmul.sv
tb_cmul_CPP := tb/unit/cmul/tb_cmul.cpp
RUNS += unit_cmul
unit_cmul_DEPS = $(BIN_tb_cmul)
unit_cmul_CMD = $(BIN_tb_cmul) $(VRUN_ARGS) +verilator+seed+15
