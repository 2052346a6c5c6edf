# make mutants: the one-line faults of tests/mutants/mutants.tsv, each applied to its own
# copy of the repository under $(BUILD)/mutants/ and run against its named test run.
# One mutant copy per core, at most four (each builds and runs its own binary).
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
# Wall clock per build, run or eqy proof; the longest proof (C01) takes about 12 minutes.
MUTANT_TIMEOUT ?= 1800
MUTANTS ?=

.PHONY: mutants mutants-print-deps
mutants:
	python3 tests/mutants/run_mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(if $(MUTANTS),--only $(MUTANTS))

# The runner asks each copy which files a run needs, to build them apart from running.
mutants-print-deps:
	@echo $($(MUTANT_RUN)_DEPS)
