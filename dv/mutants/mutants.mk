# Mutant runs

MUTANT_JOBS ?= 4

# The script draws its job slots from make's job server under make -j, else runs MUTANT_JOBS
mutants:
	+@python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout 1800
