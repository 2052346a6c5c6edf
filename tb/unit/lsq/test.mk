# kudu_lsq against the bit-true model kudu_lsq::Model at POLY_ORDER = 2 (the
# default), 1 and 3.
TESTS += tb_lsq tb_lsq_l1 tb_lsq_l3
tb_lsq_TOP := kudu_lsq
tb_lsq_RTL := $(shell cat rtl/kudu_lsq.f)
tb_lsq_CPP := tb/unit/lsq/tb_lsq.cpp tb/model/kudu_lsq_model.cpp
tb_lsq_VFLAGS := -GPOLY_ORDER=2 -CFLAGS -DLSQ_ORDER=2
tb_lsq_l1_TOP := kudu_lsq
tb_lsq_l1_RTL := $(tb_lsq_RTL)
tb_lsq_l1_CPP := $(tb_lsq_CPP)
tb_lsq_l1_VFLAGS := -GPOLY_ORDER=1 -CFLAGS -DLSQ_ORDER=1
tb_lsq_l3_TOP := kudu_lsq
tb_lsq_l3_RTL := $(tb_lsq_RTL)
tb_lsq_l3_CPP := $(tb_lsq_CPP)
tb_lsq_l3_VFLAGS := -GPOLY_ORDER=3 -CFLAGS -DLSQ_ORDER=3
RUNS += unit_lsq unit_lsq_l1 unit_lsq_l3
unit_lsq_DEPS = $(BIN_tb_lsq)
unit_lsq_CMD = $(BIN_tb_lsq) $(VRUN_ARGS) +verilator+seed+81 +seed=81
unit_lsq_l1_DEPS = $(BIN_tb_lsq_l1)
unit_lsq_l1_CMD = $(BIN_tb_lsq_l1) $(VRUN_ARGS) +verilator+seed+82 +seed=82
unit_lsq_l3_DEPS = $(BIN_tb_lsq_l3)
unit_lsq_l3_CMD = $(BIN_tb_lsq_l3) $(VRUN_ARGS) +verilator+seed+83 +seed=83
