# Router unit test, built at full size and at the layout size
TESTS += test-rtr

RTR_TB_DIR := $(BUILD)/tb_rtr
RTR_TB_SRC := dv/tb/rtr/tb_rtr.cpp
RTR_TB_LISTS := rtl/common/common.f rtl/rtr/rtr.f rtl/sva/rtr.f
RTR_TB_DEPS := $(RTR_TB_SRC) $(RTR_TB_LISTS) rtl/glc_defines.vh $(shell cat $(RTR_TB_LISTS) 2>/dev/null)
RTR_TB_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 --threads 1 -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_rtr \
  $(addprefix -f ,$(RTR_TB_LISTS))
PREBUILD += $(RTR_TB_DIR)/full/Vglc_rtr $(RTR_TB_DIR)/pnr/Vglc_rtr

$(RTR_TB_DIR)/full/Vglc_rtr: $(RTR_TB_DEPS)
	@mkdir -p $(RTR_TB_DIR)/full
	$(VERILATOR) $(RTR_TB_FLAGS) -Mdir $(RTR_TB_DIR)/full -CFLAGS "-DRTR_BUF_FLITS=128" $(RTR_TB_SRC)
	$(call vl_make_unit,$(RTR_TB_DIR)/full,glc_rtr)

$(RTR_TB_DIR)/pnr/Vglc_rtr: $(RTR_TB_DEPS)
	@mkdir -p $(RTR_TB_DIR)/pnr
	$(VERILATOR) $(RTR_TB_FLAGS) -DGLC_PNR_SIZE -Mdir $(RTR_TB_DIR)/pnr -CFLAGS "-DRTR_BUF_FLITS=32" $(RTR_TB_SRC)
	$(call vl_make_unit,$(RTR_TB_DIR)/pnr,glc_rtr)

.PHONY: test-rtr
test-rtr: $(RTR_TB_DIR)/full/Vglc_rtr $(RTR_TB_DIR)/pnr/Vglc_rtr
	$(RTR_TB_DIR)/full/Vglc_rtr +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) --seed $(SEED)
	$(RTR_TB_DIR)/pnr/Vglc_rtr +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) --seed $$(( $(SEED) + 1000 ))
