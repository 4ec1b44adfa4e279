# Mutants of the units whose own tests pass
# The equivalence proofs of surviving rows run beside the rows, and both must
# pass. A row builds its testbench in two jobs, at up to 2 GB between them.
MUTANT_COVERAGE ?= 0
MUTANT_JOBS ?= $(shell j=$(JOBS); m=$$(( $(or $(MEM_GB),2) / 2 )); [ $$m -lt $$j ] && j=$$m; echo $$(( j > 0 ? j : 1 )))

mutants:
	@BUILD=$(BUILD) JOBS=$(MUTANT_JOBS) SEED=$(SEED) MUTANT_COVERAGE=$(MUTANT_COVERAGE) bash dv/mutants/run.sh >$(BUILD)/mutant-rows.log 2>&1 & rows=$$!; \
	$(MAKE) --no-print-directory mutants-equiv; equiv=$$?; \
	wait $$rows; status=$$?; cat $(BUILD)/mutant-rows.log; \
	[ $$equiv -eq 0 ] && [ $$status -eq 0 ]

-include dv/mutants/equiv.mk

# The layout-size half of each two-size unit test, for the mutant rows that
# it kills. Each repeats the layout-size lines of its unit test, which must
# be kept the same, and stays outside make test. Every bench stops at its
# first error here, which fails it as the full count would.
.PHONY: mutant-ht-pnr mutant-link-pnr mutant-msg-pnr mutant-regs-pnr mutant-rtr-pnr mutant-push
mutant-ht-pnr: $(HT_TB_DIR)/pnr/Vtb_ht
	$(HT_TB_DIR)/pnr/Vtb_ht +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) \
	  +seed=$(SEED) +cycles=$(HT_TB_CYCLES) +maxerr=1

mutant-link-pnr: $(TB_LINK_DIR)/pnr/tb_link
	$(TB_LINK_DIR)/pnr/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --maxerr 1
	$(TB_LINK_DIR)/pnr/tb_link +verilator+rand+reset+2 +verilator+seed+1 --seed 1 --maxerr 1

mutant-msg-pnr: $(BUILD)/tb_msg/pnr/Vglc_msg
	$(BUILD)/tb_msg/pnr/Vglc_msg +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +maxerr=1

mutant-regs-pnr: $(BUILD)/tb_regs/pnr/Vglc_regs
	$(BUILD)/tb_regs/pnr/Vglc_regs +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +maxerr=1

mutant-rtr-pnr: $(RTR_TB_DIR)/pnr/Vglc_rtr
	$(RTR_TB_DIR)/pnr/Vglc_rtr +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) --seed $$(( $(SEED) + 1000 )) --maxerr 1

# The full-size half of the link and router tests, for the rows that their
# first run kills, so that these rows skip the layout-size build. Each
# repeats the first line of its unit test and must be kept the same, but
# stops at the first error.
.PHONY: mutant-link-full mutant-rtr-full
mutant-link-full: $(TB_LINK_DIR)/full/tb_link
	$(TB_LINK_DIR)/full/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --maxerr 1

mutant-rtr-full: $(RTR_TB_DIR)/full/Vglc_rtr
	$(RTR_TB_DIR)/full/Vglc_rtr +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) --seed $(SEED) --maxerr 1

# The push engine test with a tenth of its random traffic. Every row on it
# fails in the directed cases, which run before the random traffic, and the
# bench stops at the first error.
mutant-push: $(TB_PUSH_DIR)/tb_push
	$(TB_PUSH_DIR)/tb_push +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) \
	  --cycles $$(( $(TB_PUSH_CYCLES) / 10 )) --maxerr 1

# The single-size unit tests with a first-error stop, each the same line as
# its test otherwise. The RAM row needs only the macro build.
.PHONY: mutant-ht-smoke mutant-rt-smoke mutant-sp-smoke mutant-rt-push mutant-pm mutant-ram-macros
mutant-ht-smoke: $(HT_SMOKE_DIR)/tb_ht_smoke
	$(HT_SMOKE_DIR)/tb_ht_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --maxerr 1

mutant-rt-smoke: $(RT_SMOKE_DIR)/Vtb_rt_smoke
	$(RT_SMOKE_DIR)/Vtb_rt_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED) --maxerr=1

mutant-sp-smoke: $(SP_SMOKE_DIR)/Vtb_sp_smoke
	$(SP_SMOKE_DIR)/Vtb_sp_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED) --maxerr=1

mutant-rt-push: $(RT_PUSH_DIR)/Vtb_rt_push
	$(RT_PUSH_DIR)/Vtb_rt_push +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED) --maxerr=1

mutant-pm: $(PM_TB_DIR)/Vglc_pm
	$(PM_TB_DIR)/Vglc_pm +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) +maxerr=1

mutant-ram-macros: $(TB_RAM_DIR)/macros/tb_ram
	$(TB_RAM_DIR)/macros/tb_ram +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --maxerr 1
