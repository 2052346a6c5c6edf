# make coverage: every Verilator test binary rebuilt with line, branch and
# cover-property coverage, every run of RUNS on it, the data merged, and the
# sign-off bars of rtl/*.sv checked (tb/coverage/cov_report.py).
COV_DIR := $(BUILD)/cov
COV_JOBS ?= 8
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90
COV_HOOK := tb/coverage/cov_dump.cpp
COV_RUN_TIMEOUT ?= 900
# The tests never write coverage themselves: the hook writes it when each
# model is torn down (or at exit), reached through the linker so that no test
# source changes for a coverage build.
COV_WRAP := -LDFLAGS "-Wl,--wrap=_ZN13VerilatedSymsC2EP16VerilatedContext \
  -Wl,--wrap=_ZN13VerilatedSymsD2Ev"
COV_VFLAGS := --coverage-line --coverage-user $(COV_WRAP)

.PHONY: coverage cov-runs cov-clear

# One coverage binary per test binary, from the test's own _TOP, _RTL, _CPP and
# _VFLAGS, so a new test fragment is covered with no change here.
define cov_bin
$(COV_DIR)/bin/$(1)/V$($(1)_TOP): $($(1)_RTL) $($(1)_CPP) $(COV_HOOK) $(wildcard tb/model/*.h tb/top/*.h tb/unit/*.h)
	@mkdir -p $(COV_DIR)/bin/$(1)
	$(VERILATOR) $(VFLAGS_TEST) $(COV_VFLAGS) $($(1)_VFLAGS) --top-module $($(1)_TOP) \
	  -Mdir $(COV_DIR)/bin/$(1) -o V$($(1)_TOP) $($(1)_RTL) $(abspath $($(1)_CPP) $(COV_HOOK)) \
	  > $(COV_DIR)/bin/$(1).build.log 2>&1 || { tail -n 40 $(COV_DIR)/bin/$(1).build.log; exit 1; }
COVBIN_$(1) := $(COV_DIR)/bin/$(1)/V$($(1)_TOP)
endef
$(foreach t,$(TESTS),$(eval $(call cov_bin,$(t))))

# Each run replays its own _DEPS and _CMD with every test binary name bound to
# its coverage twin, the command's binaries each writing their own data file.
# The names are bound here, at parse time, because this fragment is read before
# the Makefile defines BIN_<bin>; runs that start no Verilator binary (the C++
# model's own checks) touch no RTL and are left out.
define cov_bind
$(foreach t,$(TESTS),$(eval BIN_$(t) := $(COVBIN_$(t))))
COVDEPS_$(1) := $($(1)_DEPS)
$(foreach t,$(TESTS),$(eval BIN_$(t) := $(COVBIN_$(t)) +verilator+coverage+file+$(COV_DIR)/dat/$(1).$(t).dat))
COVCMD_$(1) := $($(1)_CMD)
endef
$(foreach r,$(RUNS),$(eval $(call cov_bind,$(r))))
$(foreach t,$(TESTS),$(eval undefine BIN_$(t)))
COV_ALL_BINS := $(foreach t,$(TESTS),$(COVBIN_$(t)))
COV_RUNS := $(foreach r,$(RUNS),$(if $(filter $(COV_ALL_BINS),$(COVDEPS_$(r))),$(r)))

# A failing run still leaves its data; the verdict on it is the report's.
define cov_run
cov-run-$(1): cov-clear $(COVDEPS_$(1))
	@start=$$$$(date +%s); \
	if timeout $(COV_RUN_TIMEOUT) bash -c '$$(subst ','\'',$$(COVCMD_$(1)))' > $(COV_DIR)/logs/$(1).log 2>&1; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$$$result" > $(COV_DIR)/logs/$(1).result; \
	printf '%-34s %s  %ss\n' "$(1)" "$$$$result" "$$$$(( $$$$(date +%s) - start ))"
endef
$(foreach r,$(COV_RUNS),$(eval $(call cov_run,$(r))))

cov-clear:
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs

cov-runs: $(addprefix cov-run-,$(COV_RUNS))

coverage:
	@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-runs
	@ls $(COV_DIR)/dat/*.dat* > /dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat*
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	@rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	python3 tb/coverage/cov_report.py --dat $(COV_DIR)/merged.dat \
	  --exclusions tb/coverage/exclusions.txt --plan tb/coverage/test_plan.rst \
	  --results $(COV_DIR)/logs --known tests/known_failures.txt \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) --runs "$(COV_RUNS)"
