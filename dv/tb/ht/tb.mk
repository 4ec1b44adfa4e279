# Home tracker and directory unit test, at the layout size and at full size
TESTS += test-ht

HT_TB_DIR := $(BUILD)/tb_ht
HT_TB_SRC := dv/tb/ht/tb_ht.cpp
HT_TB_TOP := dv/tb/ht/tb_ht_top.v
HT_TB_LISTS := rtl/common/common.f rtl/dir/dir.f rtl/ht/ht.f $(wildcard rtl/sva/dir.f rtl/sva/ht.f)
HT_TB_DEPS := $(HT_TB_SRC) $(HT_TB_TOP) $(HT_TB_LISTS) rtl/glc_defines.vh rtl/dir/glc_dir_defines.vh \
  $(shell cat $(HT_TB_LISTS) 2>/dev/null)
HT_TB_FLAGS := --cc --exe --threads 1 --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module tb_ht_top -o Vtb_ht \
  $(addprefix -f ,$(HT_TB_LISTS)) $(HT_TB_TOP)
HT_TB_CYCLES ?= 20000
PREBUILD += $(HT_TB_DIR)/pnr/Vtb_ht $(HT_TB_DIR)/full/Vtb_ht

$(HT_TB_DIR)/pnr/Vtb_ht: $(HT_TB_DEPS)
	@mkdir -p $(HT_TB_DIR)/pnr
	{ $(VERILATOR) $(HT_TB_FLAGS) -DGLC_PNR_SIZE -CFLAGS "-DGLC_PNR_SIZE" --Mdir $(HT_TB_DIR)/pnr \
	  $(abspath $(HT_TB_SRC)) && $(call vl_make_unit,$(HT_TB_DIR)/pnr,tb_ht_top); } \
	  >$(HT_TB_DIR)/pnr.log 2>&1 || { tail -n 40 $(HT_TB_DIR)/pnr.log; exit 1; }

$(HT_TB_DIR)/full/Vtb_ht: $(HT_TB_DEPS)
	@mkdir -p $(HT_TB_DIR)/full
	{ $(VERILATOR) $(HT_TB_FLAGS) --Mdir $(HT_TB_DIR)/full \
	  $(abspath $(HT_TB_SRC)) && $(call vl_make_unit,$(HT_TB_DIR)/full,tb_ht_top); } \
	  >$(HT_TB_DIR)/full.log 2>&1 || { tail -n 40 $(HT_TB_DIR)/full.log; exit 1; }

# Both sizes run even when the first fails, and either failure fails the test
.PHONY: test-ht
test-ht: $(HT_TB_DIR)/pnr/Vtb_ht $(HT_TB_DIR)/full/Vtb_ht
	@status=0; \
	$(HT_TB_DIR)/pnr/Vtb_ht +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 1 )) \
	  +seed=$(SEED) +cycles=$(HT_TB_CYCLES) || status=1; \
	$(HT_TB_DIR)/full/Vtb_ht +verilator+rand+reset+2 +verilator+seed+$$(( $(SEED) + 2 )) \
	  +seed=$$(( $(SEED) + 1000 )) +cycles=$(HT_TB_CYCLES) || status=1; \
	exit $$status
