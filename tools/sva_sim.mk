# The bound checkers in poppy: each unit test that carries a proved
# checker is built by `poppy verilate` with the unit test's own Verilator
# options and run once at the layout size

POPPY ?= poppy
SVA_SIM_DIR := $(BUILD)/sva_sim
SVA_SIM_UNITS := link rtr push pm regs ht

# $(1) unit, $(2) top module, $(3) options, $(4) testbench, $(5) run arguments
define sva_sim_unit
	@mkdir -p $(SVA_SIM_DIR)/$(1)
	@echo "sva-sim $(1)"
	@{ $(POPPY) verilate $(3) --Mdir $(SVA_SIM_DIR)/$(1) -o tb $(4) && \
	  $(MAKE) --no-print-directory -C $(SVA_SIM_DIR)/$(1) -f V$(2).mk; } \
	  >$(SVA_SIM_DIR)/$(1)/build.log 2>&1 || { tail -n 30 $(SVA_SIM_DIR)/$(1)/build.log; exit 1; }
	@$(SVA_SIM_DIR)/$(1)/tb +verilator+rand+reset+2 +verilator+seed+$(SEED) $(5) \
	  >$(SVA_SIM_DIR)/$(1)/run.log 2>&1 || { tail -n 30 $(SVA_SIM_DIR)/$(1)/run.log; exit 1; }
	@tail -n 1 $(SVA_SIM_DIR)/$(1)/run.log
endef

.PHONY: sva-sim
sva-sim:
	$(call sva_sim_unit,link,glc_link,$(TB_LINK_FLAGS) -DGLC_PNR_SIZE -CFLAGS "-O1 -DTB_BUF_FLITS=32" \
	  $(addprefix -f ,$(TB_LINK_LISTS)),$(CURDIR)/dv/tb/link/tb_link.cpp,--seed $(SEED))
	$(call sva_sim_unit,rtr,glc_rtr,$(RTR_TB_FLAGS) -DGLC_PNR_SIZE -CFLAGS "-O1 -DRTR_BUF_FLITS=32",\
	  $(CURDIR)/$(RTR_TB_SRC),--seed $(SEED))
	$(call sva_sim_unit,push,glc_push,$(TB_PUSH_FLAGS) $(addprefix -f ,$(TB_PUSH_LISTS)),\
	  $(CURDIR)/dv/tb/push/tb_push.cpp,--seed $(SEED) --cycles $(TB_PUSH_CYCLES))
	$(call sva_sim_unit,pm,glc_pm,$(PM_TB_FLAGS) -CFLAGS -O1,$(CURDIR)/$(PM_TB_SRC),+seed=$(SEED))
	$(call sva_sim_unit,regs,glc_regs,$(REGS_TB_FLAGS) -DGLC_PNR_SIZE -CFLAGS -DGLC_PNR_SIZE \
	  -f rtl/regs/regs.f -f rtl/sva/regs.f,$(CURDIR)/$(REGS_TB_SRC),+seed=$(SEED))
	$(call sva_sim_unit,ht,tb_ht_top,$(filter-out -o Vtb_ht,$(HT_TB_FLAGS)) -DGLC_PNR_SIZE \
	  -CFLAGS "-O1 -DGLC_PNR_SIZE",$(CURDIR)/$(HT_TB_SRC),+seed=$(SEED) +cycles=$(HT_TB_CYCLES))
