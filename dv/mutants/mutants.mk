MUTANT_JOBS ?= $(JOBS)

# A mutant build carries no coverage and runs one job beside the other mutants. Its generated C++ is
# not grouped, so that the copies of one unit share the compiled files the fault leaves unchanged.
MUTANT_MAKE_ARGS := VFLAGS_COVERAGE= BUILD_JOBS=1 OUTPUT_GROUPS=0

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(MUTANT_JOBS) --make-args '$(MUTANT_MAKE_ARGS)'
