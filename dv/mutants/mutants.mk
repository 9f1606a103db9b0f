MUTANT_JOBS ?= $(JOBS)

# A mutant build carries no coverage, runs one unit test and is compiled once, so it is built for
# the shortest compile, one job each, beside the other mutants.
MUTANT_MAKE_ARGS := VFLAGS_COVERAGE= BUILD_JOBS=1 VERILATOR_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(MUTANT_JOBS) --make-args '$(MUTANT_MAKE_ARGS)'
