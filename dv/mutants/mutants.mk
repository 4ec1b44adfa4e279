# Mutants of the units whose own tests pass
# The equivalence proofs of surviving rows run first and must pass
mutants: mutants-equiv
	@BUILD=$(BUILD) JOBS=$(JOBS) SEED=$(SEED) bash dv/mutants/run.sh

-include dv/mutants/equiv.mk
