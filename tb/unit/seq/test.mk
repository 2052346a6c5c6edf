# kudu_sequencer alone; the bench plays every partner (the monitor included) and
# takes the abort index from the bit-true model's timing helper. AXI_AW = 24 so
# that descriptor addresses beyond the address space can be tried. The formal
# flow's port properties are bound in (flow/formal/kudu_props_sequencer.sv).
TESTS += tb_seq
tb_seq_TOP := kudu_tb_seq
tb_seq_RTL := rtl/kudu_pkg.sv rtl/kudu_sequencer.sv flow/formal/kudu_props_sequencer.sv \
  tb/unit/seq/kudu_bind_seq.sv tb/unit/seq/kudu_tb_seq.sv
tb_seq_CPP := tb/unit/seq/tb_seq.cpp tb/model/kudu_model.cpp
tb_seq_VFLAGS := -GAXI_AW=24
RUNS += unit_seq
unit_seq_DEPS = $(BIN_tb_seq)
unit_seq_CMD = $(BIN_tb_seq) $(VRUN_ARGS) +verilator+seed+21 +seed=21
