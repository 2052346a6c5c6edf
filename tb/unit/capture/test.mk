# kudu_capture against a C++ write-port responder, built at BURST_LEN 8, 4, 2 and 16
# (at 2 the 4-beat status record is longer than BURST_LEN; at 16 capture bursts stop at
# 8 beats, half the 17-entry store), with the formal flow's port properties of the status
# write bound in (flow/formal/kudu_props_capture.sv).
TESTS += tb_capture tb_capture_bl4 tb_capture_bl2 tb_capture_bl16
tb_capture_TOP := kudu_capture
tb_capture_RTL := rtl/kudu_pkg.sv rtl/kudu_storage.sv rtl/kudu_fifo.sv rtl/kudu_capture.sv \
  flow/formal/kudu_props_capture.sv tb/unit/capture/kudu_bind_capture.sv
tb_capture_CPP := tb/unit/capture/tb_capture.cpp tb/model/kudu_model.cpp
tb_capture_VFLAGS := -GDATA_W=18 -GBURST_LEN=8 -CFLAGS -DTB_BURST_LEN=8
tb_capture_bl4_TOP := kudu_capture
tb_capture_bl4_RTL := $(tb_capture_RTL)
tb_capture_bl4_CPP := $(tb_capture_CPP)
tb_capture_bl4_VFLAGS := -GDATA_W=18 -GBURST_LEN=4 -CFLAGS -DTB_BURST_LEN=4
tb_capture_bl2_TOP := kudu_capture
tb_capture_bl2_RTL := $(tb_capture_RTL)
tb_capture_bl2_CPP := $(tb_capture_CPP)
tb_capture_bl2_VFLAGS := -GDATA_W=18 -GBURST_LEN=2 -CFLAGS -DTB_BURST_LEN=2
tb_capture_bl16_TOP := kudu_capture
tb_capture_bl16_RTL := $(tb_capture_RTL)
tb_capture_bl16_CPP := $(tb_capture_CPP)
tb_capture_bl16_VFLAGS := -GDATA_W=18 -GBURST_LEN=16 -CFLAGS -DTB_BURST_LEN=16
RUNS += unit_capture
unit_capture_DEPS = $(BIN_tb_capture) $(BIN_tb_capture_bl4) $(BIN_tb_capture_bl2) $(BIN_tb_capture_bl16)
unit_capture_CMD = $(BIN_tb_capture) $(VRUN_ARGS) +verilator+seed+41 && \
  $(BIN_tb_capture_bl4) $(VRUN_ARGS) +verilator+seed+42 && \
  $(BIN_tb_capture_bl2) $(VRUN_ARGS) +verilator+seed+43 && \
  $(BIN_tb_capture_bl16) $(VRUN_ARGS) +verilator+seed+44
