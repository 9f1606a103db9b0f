MUTANT_JOBS ?= $(JOBS)

# A mutant copy is built with the flags of the test build, coverage included, so the compiler cache
# already holds every file that its fault leaves unchanged. It compiles with one job, because the
# copies run side by side.
MUTANT_MAKE_ARGS := BUILD_JOBS=1

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(MUTANT_JOBS) --make-args '$(MUTANT_MAKE_ARGS)'
