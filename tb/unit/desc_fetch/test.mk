# kudu_desc_fetch with a scripted read responder; two builds: the default
# (AXI_AW = 32, MAX_SAMPLES = 4096) and a small address space (AXI_AW = 20,
# MAX_SAMPLES = 300) for buffer ends beyond 2^AXI_AW.
TESTS += tb_desc_fetch
tb_desc_fetch_TOP := kudu_tb_desc_fetch
tb_desc_fetch_RTL := rtl/kudu_pkg.sv rtl/kudu_desc_fetch.sv tb/unit/desc_fetch/kudu_tb_desc_fetch.sv
tb_desc_fetch_CPP := tb/unit/desc_fetch/tb_desc_fetch.cpp tb/model/kudu_model.cpp
TESTS += tb_desc_fetch_aw20
tb_desc_fetch_aw20_TOP := kudu_tb_desc_fetch
tb_desc_fetch_aw20_RTL := $(tb_desc_fetch_RTL)
tb_desc_fetch_aw20_CPP := $(tb_desc_fetch_CPP)
tb_desc_fetch_aw20_VFLAGS := -GAXI_AW=20 -GMAX_SAMPLES=300
RUNS += unit_desc_fetch
unit_desc_fetch_DEPS = $(BIN_tb_desc_fetch) $(BIN_tb_desc_fetch_aw20)
unit_desc_fetch_CMD = $(BIN_tb_desc_fetch) $(VRUN_ARGS) +verilator+seed+31 +seed=31 && \
  $(BIN_tb_desc_fetch_aw20) $(VRUN_ARGS) +verilator+seed+32 +seed=32
