# Mutants of the units whose own tests pass
# The equivalence proofs of surviving rows run first and must pass
# A row builds its testbench in two jobs, at up to 2 GB between them
MUTANT_JOBS ?= $(shell j=$(JOBS); m=$$(( $(or $(MEM_GB),2) / 2 )); [ $$m -lt $$j ] && j=$$m; echo $$(( j > 0 ? j : 1 )))

mutants: mutants-equiv
	@BUILD=$(BUILD) JOBS=$(MUTANT_JOBS) SEED=$(SEED) bash dv/mutants/run.sh

-include dv/mutants/equiv.mk
