# kudu_predistort at DATA_W = 18, DEPTH = 256 against kudu_pd::Predistort, cycle for cycle,
# in a wrapper that adds the formal proof's properties as concurrent SVA.
TESTS += tb_predistort
tb_predistort_TOP := kudu_predistort_tb
tb_predistort_RTL := $(shell cat rtl/kudu_predistort.f) tb/unit/predistort/kudu_predistort_tb.sv
tb_predistort_CPP := tb/unit/predistort/tb_predistort.cpp tb/model/kudu_predistort_model.cpp
tb_predistort_VFLAGS := -GDATA_W=18 -GDEPTH=256
RUNS += unit_predistort
unit_predistort_DEPS = $(BIN_tb_predistort)
unit_predistort_CMD = $(BIN_tb_predistort) $(VRUN_ARGS) +verilator+seed+41 +seed=41
