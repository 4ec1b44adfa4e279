# Mutants of the units whose own tests pass
# The equivalence proofs of surviving rows run beside the rows, and both must
# pass. A row builds its testbench in two jobs, at up to 2 GB between them.
MUTANT_JOBS ?= $(shell j=$(JOBS); m=$$(( $(or $(MEM_GB),2) / 2 )); [ $$m -lt $$j ] && j=$$m; echo $$(( j > 0 ? j : 1 )))

mutants:
	@BUILD=$(BUILD) JOBS=$(MUTANT_JOBS) SEED=$(SEED) bash dv/mutants/run.sh >$(BUILD)/mutant-rows.log 2>&1 & rows=$$!; \
	$(MAKE) --no-print-directory mutants-equiv; equiv=$$?; \
	wait $$rows; status=$$?; cat $(BUILD)/mutant-rows.log; \
	[ $$equiv -eq 0 ] && [ $$status -eq 0 ]

-include dv/mutants/equiv.mk
