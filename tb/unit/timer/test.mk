# kudu_sample_timer at SAMPLE_DIV 128 and 500, through one wrapper.
TESTS += tb_sample_timer
tb_sample_timer_TOP := kudu_tb_sample_timer
tb_sample_timer_RTL := rtl/kudu_pkg.sv rtl/kudu_sample_timer.sv tb/unit/timer/kudu_tb_sample_timer.sv
tb_sample_timer_CPP := tb/unit/timer/tb_sample_timer.cpp
RUNS += unit_timer
unit_timer_DEPS = $(BIN_tb_sample_timer)
unit_timer_CMD = $(BIN_tb_sample_timer) $(VRUN_ARGS) +verilator+seed+16
