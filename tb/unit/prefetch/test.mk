# kudu_prefetch against a C++ read-port responder, built at BURST_LEN 8 and 16,
# with the formal flow's port properties bound in (flow/formal/kudu_props_prefetch.sv).
TESTS += tb_prefetch tb_prefetch_bl16
tb_prefetch_TOP := kudu_prefetch
tb_prefetch_RTL := rtl/kudu_pkg.sv rtl/kudu_storage.sv rtl/kudu_fifo.sv rtl/kudu_prefetch.sv \
  flow/formal/kudu_props_prefetch.sv tb/unit/prefetch/kudu_bind_prefetch.sv
tb_prefetch_CPP := tb/unit/prefetch/tb_prefetch.cpp tb/model/kudu_model.cpp
tb_prefetch_VFLAGS := -GDATA_W=18 -GBURST_LEN=8 -CFLAGS -DTB_BURST_LEN=8
tb_prefetch_bl16_TOP := kudu_prefetch
tb_prefetch_bl16_RTL := $(tb_prefetch_RTL)
tb_prefetch_bl16_CPP := $(tb_prefetch_CPP)
tb_prefetch_bl16_VFLAGS := -GDATA_W=18 -GBURST_LEN=16 -CFLAGS -DTB_BURST_LEN=16
RUNS += unit_prefetch
unit_prefetch_DEPS = $(BIN_tb_prefetch) $(BIN_tb_prefetch_bl16)
unit_prefetch_CMD = $(BIN_tb_prefetch) $(VRUN_ARGS) +verilator+seed+31 && $(BIN_tb_prefetch_bl16) $(VRUN_ARGS) +verilator+seed+32
RUNS += unit_prefetch_stall16
unit_prefetch_stall16_DEPS = $(BIN_tb_prefetch)
unit_prefetch_stall16_CMD = $(BIN_tb_prefetch) $(VRUN_ARGS) +verilator+seed+31 +stall16
