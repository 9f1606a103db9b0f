.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(MUTANT_JOBS)

MUTANT_JOBS ?= 4
