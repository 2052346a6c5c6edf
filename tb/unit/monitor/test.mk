# kudu_monitor at DATA_W = 18: the monitor stream and the pulse statistics
# against kudu::Model pulses and directed corners.
TESTS += tb_monitor
tb_monitor_TOP := kudu_monitor
tb_monitor_RTL := rtl/kudu_pkg.sv rtl/kudu_mul.sv rtl/kudu_monitor.sv
tb_monitor_CPP := tb/unit/monitor/tb_monitor.cpp tb/model/kudu_model.cpp
tb_monitor_VFLAGS := -GDATA_W=18
RUNS += unit_monitor
unit_monitor_DEPS = $(BIN_tb_monitor)
unit_monitor_CMD = $(BIN_tb_monitor) $(VRUN_ARGS) +verilator+seed+23 +seed=23
