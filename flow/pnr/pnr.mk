# make pnr: release sign-off. The stock OpenROAD flow lays kudu_llrf out on ASAP7 in a folder
# outside the repository, the reports are checked (routed, DRC-clean, setup and hold met at WC
# and BC), and the final netlist runs one top-level harness case and an X-start reset check.
PNR_DIR ?= /tmp/kudu-pnr
PNR_CORES ?= 4
# PNR_SKIP_FLOW=1 checks a layout already finished in PNR_DIR instead of making a new one.
PNR_SKIP_FLOW ?=
PNR_RESULTS = $(PNR_DIR)/work/results/asap7/kudu_llrf/base
PNR_LOGS = $(PNR_DIR)/work/logs/asap7/kudu_llrf/base
PNR_REPORTS = $(PNR_DIR)/work/reports/asap7/kudu_llrf/base
PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_OUT = $(BUILD)/pnr
# The flow runs in a make of its own: none of this make's command-line settings leak into it.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_DIR)/src/flow/config.mk KUDU_ROOT=$(PNR_DIR)/src \
  WORK_HOME=$(PNR_DIR)/work NUM_CORES=$(PNR_CORES)

# The platform's behavioural cell models (typical corner; function is the same at every corner).
# Verilator takes the combinational ones and flow/pnr/kudu_gl_flops.v for the flip-flops (it
# does not update the library's sequential UDPs as flip-flops); Icarus takes the library's own.
PNR_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELLS_COMB = $(addprefix $(PNR_CELL_DIR)/, asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
PNR_CELLS_VERILATOR = $(PNR_CELLS_COMB) flow/pnr/kudu_gl_flops.v
PNR_CELLS_ICARUS = $(PNR_CELLS_COMB) $(PNR_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v

# Gate-level harness: the top-level C++ harness on the netlist behind a port-mapping wrapper.
# At Verilator's default -Os the C++ of a 50,000-cell netlist compiles for far longer than the
# case runs; -O1 builds in a few minutes.
PNR_GL_JOBS ?= 4
PNR_GL_BIN = $(PNR_OUT)/gl/Vkudu_tb_top_gl
PNR_GL_VFLAGS := --cc --exe --build --assert --no-timing --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps \
  --prefix Vkudu_tb_top --top-module kudu_tb_top +define+KUDU_GATE_LEVEL \
  -CFLAGS "-std=c++17 -I$(CURDIR)/tb/model -I$(CURDIR)/tb/top -I$(CURDIR)/tb/coverage" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j $(PNR_GL_JOBS)
PNR_GL_CPP := tb/top/harness.cpp tb/top/axi_mem.cpp tb/top/host.cpp tb/top/scoreboard.cpp \
  tb/model/kudu_model.cpp

.PHONY: pnr pnr-flow pnr-check pnr-gl pnr-gl-harness pnr-gl-reset pnr-tools

pnr: pnr-check pnr-gl
	@grep -h -E '^(MEASURED|RESULT)' $(PNR_OUT)/check.log $(PNR_OUT)/gl_harness.log \
	  $(PNR_OUT)/gl_reset.log
	@echo "pnr: layout signed off and netlist checked"

pnr-tools:
	@case "$(abspath $(PNR_DIR))/" in "$(CURDIR)/"*|/) echo "pnr: PNR_DIR must be outside the repository"; exit 1;; esac
	@test -n "$(FLOW_HOME)" && test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME is not the OpenROAD flow"; exit 1; }
	@for tool in openroad yosys verilator iverilog vvp python3; do \
	  command -v $$tool >/dev/null || { echo "pnr: $$tool not found"; exit 1; }; done

# A fresh copy of the design and flow settings, then the whole flow from synthesis to finish.
pnr-flow: pnr-tools
ifeq ($(PNR_SKIP_FLOW),)
	rm -rf $(PNR_DIR)/src $(PNR_DIR)/work
	mkdir -p $(PNR_DIR)/src
	cp -r rtl flow $(PNR_DIR)/src/
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
else
	@echo "pnr: checking the existing layout in $(PNR_DIR)"
endif

# Per-corner slack on the extracted parasitics and the unrouted-net count, then the verdict
# (pnr_check.py takes the flow log folder, the flow report folder and the sign-off log).
pnr-check: pnr-flow
	@mkdir -p $(PNR_OUT)/signoff
	$(PNR_FLOW) RESULTS_DIR=$(PNR_RESULTS) LOG_DIR=$(abspath $(PNR_OUT)/signoff) \
	  OBJECTS_DIR=$(abspath $(PNR_OUT)/signoff) REPORTS_DIR=$(abspath $(PNR_OUT)/signoff) \
	  RUN_SCRIPT=$(CURDIR)/flow/pnr/kudu_signoff.tcl RUN_LOG_NAME_STEM=signoff run \
	  > $(PNR_OUT)/signoff.out 2>&1 || { tail -n 30 $(PNR_OUT)/signoff.out; exit 1; }
	python3 flow/pnr/pnr_check.py $(PNR_LOGS) $(PNR_REPORTS) $(PNR_OUT)/signoff.out \
	  | tee $(PNR_OUT)/check.log; exit $${PIPESTATUS[0]}

pnr-gl: pnr-gl-harness pnr-gl-reset

# The netlist comes from the flow; without it the gate-level runs cannot run, so they fail.
$(PNR_NETLIST):
	@echo "pnr: no netlist $@: the layout has not finished"; exit 1

$(PNR_GL_BIN): $(PNR_NETLIST) tb/top/kudu_tb_top.sv flow/pnr/kudu_gl_flops.v rtl/kudu_pkg.sv \
    $(PNR_GL_CPP) \
    $(wildcard tb/model/*.h tb/top/*.h tb/coverage/*.h)
	@mkdir -p $(PNR_OUT)/gl
	$(VERILATOR) $(PNR_GL_VFLAGS) -Mdir $(PNR_OUT)/gl -o Vkudu_tb_top_gl rtl/kudu_pkg.sv \
	  tb/top/kudu_tb_top.sv $(PNR_NETLIST) $(PNR_CELLS_VERILATOR) $(abspath $(PNR_GL_CPP)) \
	  > $(PNR_OUT)/gl_build.log 2>&1 || { tail -n 40 $(PNR_OUT)/gl_build.log; exit 1; }

# One top-level case on gates: the closed loop, checked sample for sample against the model.
pnr-gl-harness: pnr-tools $(PNR_GL_BIN)
	$(PNR_GL_BIN) $(VRUN_ARGS) +verilator+seed+101 +seed=101 +case=closed_loop \
	  > $(PNR_OUT)/gl_harness.log 2>&1 || { tail -n 30 $(PNR_OUT)/gl_harness.log; exit 1; }
	@echo "RESULT pnr_gl_harness PASS: top_closed_loop on $(notdir $(PNR_NETLIST))" >> $(PNR_OUT)/gl_harness.log
	@grep -E '^(MEASURED|RESULT)' $(PNR_OUT)/gl_harness.log

# Icarus from X: no cell is given a value, reset alone must make every control output known.
pnr-gl-reset: pnr-tools $(PNR_NETLIST)
	@mkdir -p $(PNR_OUT)
	iverilog -g2012 -DKUDU_TYPES_ONLY -o $(PNR_OUT)/gl_reset.vvp -s kudu_gl_reset_tb rtl/kudu_pkg.sv \
	  flow/pnr/kudu_gl_reset_tb.sv $(PNR_NETLIST) $(PNR_CELLS_ICARUS) > $(PNR_OUT)/gl_reset_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(PNR_OUT)/gl_reset_build.log | tail -n 30; exit 1; }
	vvp -n $(PNR_OUT)/gl_reset.vvp > $(PNR_OUT)/gl_reset.log 2>&1 || { tail -n 30 $(PNR_OUT)/gl_reset.log; exit 1; }
	@grep -E '^(MEASURED|RESULT|ERROR)' $(PNR_OUT)/gl_reset.log
	@grep -q '^RESULT pnr_gl_reset PASS' $(PNR_OUT)/gl_reset.log
