# kudu_vsum at DATA_W = 18 against the bit-true model kudu_vsum::Model.
TESTS += tb_vsum
tb_vsum_TOP := kudu_vsum
tb_vsum_RTL := $(shell cat rtl/kudu_vsum.f)
tb_vsum_CPP := tb/unit/vsum/tb_vsum.cpp tb/model/kudu_vsum_model.cpp
tb_vsum_VFLAGS := -GDATA_W=18
RUNS += unit_vsum
unit_vsum_DEPS = $(BIN_tb_vsum)
unit_vsum_CMD = $(BIN_tb_vsum) $(VRUN_ARGS) +verilator+seed+43 +seed=43
