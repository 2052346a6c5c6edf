# make coverage: every Verilator test binary rebuilt with line, branch and
# cover-property coverage, every run that starts one replayed on the coverage
# builds, the data merged, and the sign-off bars of rtl/*.sv checked
# (tb/coverage/cov_report.py), per file and per top. Read after the Makefile
# defines BIN_<bin>.
COV_DIR := $(BUILD)/cov
# One coverage build or run per core, so a run's wall clock does not grow with
# the machine's core count against COV_RUN_TIMEOUT.
COV_JOBS ?= $(shell nproc)
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90
COV_RUN_TIMEOUT ?= 900

# The coverage builds are the Makefile's own test binaries, built by a second
# make with BUILD = $(COV_DIR) and the coverage flags added to VFLAGS_TEST. Each
# test's main() writes its data file when built with coverage.
COV_VFLAGS := --coverage-line --coverage-user
COV_BINS := $(foreach t,$(TESTS),$(COV_DIR)/v/$(t)/V$($(t)_TOP))

# A run is covered when it starts a test binary. Its coverage command is its own
# _CMD with $(BUILD)/ moved to $(COV_DIR)/ (binaries and scratch files alike)
# and each binary given a data file of its own, <run>.<bin>.dat, because one run
# may start several binaries.
COV_TEST_BINS := $(foreach t,$(TESTS),$(BIN_$(t)))
COV_RUNS := $(foreach r,$(RUNS),$(if $(filter $(COV_TEST_BINS),$($(r)_DEPS)),$(r)))
# The rtl/*.sv that some test binary compiles: the report checks that every
# design file is among them.
COV_RTL_COMPILED := $(sort $(filter rtl/%.sv,$(foreach t,$(TESTS),$($(t)_RTL))))
$(foreach t,$(TESTS),$(eval COV_NAME_$(COV_DIR)/v/$(t)/V$($(t)_TOP) := $(t)))
cov_arg = $(if $(COV_NAME_$(2)),$(2) +verilator+coverage+file+$(COV_DIR)/dat/$(1).$(COV_NAME_$(2)).dat,$(2))
cov_cmd = $(foreach token,$(subst $(BUILD)/,$(COV_DIR)/,$($(1)_CMD)),$(call cov_arg,$(1),$(token)))

.PHONY: coverage cov-bins cov-runs $(addprefix cov-run-,$(COV_RUNS))

cov-bins:
	@$(MAKE) --no-print-directory -j$(COV_JOBS) BUILD=$(COV_DIR) \
	  'VFLAGS_TEST=$(VFLAGS_TEST) $(COV_VFLAGS)' $(COV_BINS)

# A failing run still leaves its data; the verdict on it is the report's.
define cov_run
cov-run-$(1):
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs; start=$$$$(date +%s); \
	if timeout $(COV_RUN_TIMEOUT) bash -c '$$(subst ','\'',$$(call cov_cmd,$(1)))' > $(COV_DIR)/logs/$(1).log 2>&1; \
	then result=PASS; else result=FAIL; fi; \
	echo "$$$$result" > $(COV_DIR)/logs/$(1).result; \
	printf '%-34s %s  %ss\n' "$(1)" "$$$$result" "$$$$(( $$$$(date +%s) - start ))"
endef
$(foreach r,$(COV_RUNS),$(eval $(call cov_run,$(r))))

cov-runs: $(addprefix cov-run-,$(COV_RUNS))

coverage: cov-bins
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/logs $(COV_DIR)/annotated
	@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-runs
	@ls $(COV_DIR)/dat/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	python3 tb/coverage/cov_report.py --dat $(COV_DIR)/merged.dat \
	  --exclusions tb/coverage/exclusions.txt --plan tb/coverage/test_plan.rst \
	  --results $(COV_DIR)/logs --known tests/known_failures.txt \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) --runs "$(COV_RUNS)" \
	  --compiled "$(COV_RTL_COMPILED)"
