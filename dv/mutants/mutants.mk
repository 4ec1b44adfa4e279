# Mutants of the units whose own tests pass
mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) SEED=$(SEED) bash dv/mutants/run.sh

-include dv/mutants/equiv.mk
