# Mutant runs

MUTANT_JOBS ?= 4

mutants:
	@python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout 1800
