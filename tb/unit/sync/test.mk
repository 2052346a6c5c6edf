# kudu_sync: reset values and the two-edge delay, through one wrapper.
TESTS += tb_sync
tb_sync_TOP := kudu_tb_sync
tb_sync_RTL := rtl/kudu_sync.sv tb/unit/sync/kudu_tb_sync.sv
tb_sync_CPP := tb/unit/sync/tb_sync.cpp
RUNS += unit_sync
unit_sync_DEPS = $(BIN_tb_sync)
unit_sync_CMD = $(BIN_tb_sync) $(VRUN_ARGS) +verilator+seed+13
