# kudu-llrf: make lint | test | elab | all
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
VJOBS ?= 2

RTL_FILES := $(shell cat rtl/kudu_llrf.f)
# Every top has its file list rtl/<top>.f: kudu_llrf and its companion blocks.
TOPS := $(patsubst rtl/%.f,%,$(wildcard rtl/kudu_*.f))
RST_SOURCES := $(wildcard doc/*.rst tb/coverage/*.rst tests/cases/*.rst)
SV_SOURCES := $(wildcard rtl/*.sv tb/*/*.sv tb/*/*/*.sv flow/*/*.sv tests/*/*.sv)

# Verilator builds for tests: assertions on, random initial state, no -march. No loop
# vectorization: gcc 12 at -O2 stored a wide $past copy of bench_lsq's coverage build with
# 16-byte aligned vector moves (movaps) to a model member that is only 8-byte aligned, and
# the run crashed; scalar code has no such alignment assumption.
VFLAGS_TEST := --cc --exe --build --assert --no-timing -O2 \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O2 -fno-tree-vectorize -std=c++17 -I$(CURDIR)/tb/model -I$(CURDIR)/tb/top -I$(CURDIR)/tb/unit -I$(CURDIR)/tb/coverage" \
  -j $(VJOBS)

# Each test fragment adds to TESTS (Verilator binaries), RUNS (test runs) and
# sets <bin>_TOP, <bin>_RTL, <bin>_CPP, <bin>_VFLAGS, <run>_CMD, <run>_DEPS.
VRUN_ARGS := +verilator+rand+reset+2
TESTS :=
RUNS :=
include $(wildcard tb/*/test.mk tb/unit/*/test.mk tb/bench/*/test.mk)

.PHONY: all lint test test-build elab clean $(addprefix run-,$(RUNS))
all: lint test elab

# ---------------------------------------------------------------------------
# lint: Verilator -Wall, slang with warnings, Verible format check
# ---------------------------------------------------------------------------
lint:
	@for top in $(TOPS); do \
	  echo "lint $$top"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top -f rtl/$$top.f || exit 1; \
	  slang --top $$top -Wextra -Wpedantic --error-limit 50 -q -f rtl/$$top.f || exit 1; \
	  slang --top $$top -Wextra -Wpedantic --error-limit 50 -q -DFORMAL -DSYNTHESIS -f rtl/$$top.f || exit 1; \
	done
	@for f in $(SV_SOURCES); do verible-verilog-format --verify $$f || { echo "format: $$f"; exit 1; }; done
	@for f in $(RST_SOURCES); do python3 -m docutils --halt=warning --report=warning $$f /dev/null || { echo "rst: $$f"; exit 1; }; done
	@echo "lint: clean ($(TOPS))"

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design; no latch, loop, undriven or multi-driven net
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab $$top"; \
	  TOP=$$top yosys -q -l $(BUILD)/elab/$$top.log -c flow/elab.tcl || exit 1; \
	done
	@echo "elab: clean ($(TOPS))"

# ---------------------------------------------------------------------------
# test: every unit and top-level test run, then the closing count
# ---------------------------------------------------------------------------
define verilator_bin
$(BUILD)/v/$(1)/V$($(1)_TOP): $($(1)_RTL) $($(1)_CPP) $(wildcard tb/model/*.h tb/top/*.h tb/unit/*.h tb/coverage/*.h)
	@mkdir -p $(BUILD)/v/$(1)
	$(VERILATOR) $(VFLAGS_TEST) $($(1)_VFLAGS) --top-module $($(1)_TOP) \
	  -Mdir $(BUILD)/v/$(1) -o V$($(1)_TOP) $($(1)_RTL) $(abspath $($(1)_CPP)) > $(BUILD)/v/$(1).build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/v/$(1).build.log; exit 1; }
BIN_$(1) := $(BUILD)/v/$(1)/V$($(1)_TOP)
endef
$(foreach t,$(TESTS),$(eval $(call verilator_bin,$(t))))
# Sign-off targets (coverage, formal, mutants, pnr) each keep their rules in a
# fragment, read after the test binaries are defined so they can use BIN_<bin>.
include $(wildcard tb/coverage/*.mk flow/formal/*.mk tests/mutants/*.mk flow/pnr/*.mk)

define test_run
run-$(1): $($(1)_DEPS)
	$($(1)_CMD)
endef
$(foreach r,$(RUNS),$(eval $(call test_run,$(r))))

test-build: $(foreach t,$(TESTS),$(BUILD)/v/$(t)/V$($(t)_TOP)) $(sort $(foreach r,$(RUNS),$($(r)_DEPS)))

# The binaries build one per core at a time (each Verilator build compiles in parallel too).
BUILD_JOBS ?= $(shell nproc)
test:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) test-build
	@BUILD=$(BUILD) bash tb/run_tests.sh $(RUNS)

clean:
	rm -rf $(BUILD)
