# kudu_mul at each operand width used, through one wrapper.
TESTS += tb_mul
tb_mul_TOP := kudu_tb_mul
tb_mul_RTL := rtl/kudu_mul.sv tb/unit/mul/kudu_tb_mul.sv
tb_mul_CPP := tb/unit/mul/tb_mul.cpp
RUNS += unit_mul
unit_mul_DEPS = $(BIN_tb_mul)
unit_mul_CMD = $(BIN_tb_mul) $(VRUN_ARGS) +verilator+seed+12
