# kudu_axi_master at the default widths and BURST_LEN = 8, against a C++ AXI
# slave with random latency and backpressure, two read clients and a write client.
TESTS += tb_axi_master
tb_axi_master_TOP := kudu_tb_axi_master
tb_axi_master_RTL := rtl/kudu_pkg.sv rtl/kudu_storage.sv rtl/kudu_fifo.sv rtl/kudu_axi_master.sv \
  tb/unit/axi_master/kudu_tb_axi_master.sv
tb_axi_master_CPP := tb/unit/axi_master/tb_axi_master.cpp
RUNS += unit_axi_master
unit_axi_master_DEPS = $(BIN_tb_axi_master)
unit_axi_master_CMD = $(BIN_tb_axi_master) $(VRUN_ARGS) +verilator+seed+41 +seed=41
