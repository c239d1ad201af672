# Mutant runs

MUTANT_JOBS ?= 4

# The script draws its job slots from make's job server under make -j, else runs MUTANT_JOBS. The
# wall-clock limit covers a shared build and its baseline in one call, which can take half an
# hour on two loaded cores, and each top-level test also has its own limit.
mutants:
	+@python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout 3600
