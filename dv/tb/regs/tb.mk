# Register block unit test, at both sizes
TESTS += test-regs

REGS_TB_SRC := dv/tb/regs/tb_regs.cpp
REGS_TB_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_regs \
  -CFLAGS -I$(CURDIR)/sw
PREBUILD += $(BUILD)/tb_regs/full/Vglc_regs $(BUILD)/tb_regs/pnr/Vglc_regs

$(BUILD)/tb_regs/full/Vglc_regs: $(REGS_TB_SRC) sw/glc_regs.h rtl/regs/glc_regs.v rtl/sva/regs_apb_sva.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(REGS_TB_FLAGS) --Mdir $(dir $@) -f rtl/regs/regs.f -f rtl/sva/regs.f $(abspath $(REGS_TB_SRC))
	$(call vl_make_quick,$(dir $@),glc_regs)

$(BUILD)/tb_regs/pnr/Vglc_regs: $(REGS_TB_SRC) sw/glc_regs.h rtl/regs/glc_regs.v rtl/sva/regs_apb_sva.sv
	mkdir -p $(dir $@)
	$(VERILATOR) $(REGS_TB_FLAGS) -DGLC_PNR_SIZE -CFLAGS -DGLC_PNR_SIZE --Mdir $(dir $@) \
	  -f rtl/regs/regs.f -f rtl/sva/regs.f $(abspath $(REGS_TB_SRC))
	$(call vl_make_quick,$(dir $@),glc_regs)

.PHONY: test-regs
test-regs: $(BUILD)/tb_regs/full/Vglc_regs $(BUILD)/tb_regs/pnr/Vglc_regs
	$(BUILD)/tb_regs/full/Vglc_regs +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
	$(BUILD)/tb_regs/pnr/Vglc_regs +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
