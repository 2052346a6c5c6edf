# kudu_fifo at depth 16, widths 36 and 72, through one wrapper.
TESTS += tb_fifo
tb_fifo_TOP := kudu_tb_fifo
tb_fifo_RTL := rtl/kudu_storage.sv rtl/kudu_fifo.sv tb/unit/fifo/kudu_tb_fifo.sv
tb_fifo_CPP := tb/unit/fifo/tb_fifo.cpp
RUNS += unit_fifo
unit_fifo_DEPS = $(BIN_tb_fifo)
unit_fifo_CMD = $(BIN_tb_fifo) $(VRUN_ARGS) +verilator+seed+14
