# kudu_interlock against kudu_il::Interlock, cycle for cycle, in a wrapper that
# adds the formal proof's properties as concurrent SVA.
TESTS += tb_interlock
tb_interlock_TOP := kudu_interlock_tb
tb_interlock_RTL := $(shell cat rtl/kudu_interlock.f) tb/unit/interlock/kudu_interlock_tb.sv
tb_interlock_CPP := tb/unit/interlock/tb_interlock.cpp tb/model/kudu_interlock_model.cpp
RUNS += unit_interlock
unit_interlock_DEPS = $(BIN_tb_interlock)
unit_interlock_CMD = $(BIN_tb_interlock) $(VRUN_ARGS) +verilator+seed+43 +seed=43
