# Home tracker bring-up: directed flows through the HT and the directory at the layout size

TESTS += test-ht-smoke

HT_SMOKE_DIR := $(BUILD)/tb_ht_smoke
HT_SMOKE_LISTS := rtl/common/common.f rtl/dir/dir.f rtl/ht/ht.f rtl/sva/dir.f rtl/sva/ht.f
HT_SMOKE_RTL := $(shell cat $(HT_SMOKE_LISTS) 2>/dev/null) rtl/dir/glc_dir_defines.vh
HT_SMOKE_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 --threads 1 -Wno-fatal -Wno-lint -Wno-style -Irtl -DGLC_PNR_SIZE \
  --top-module glc_ht_smoke_top
PREBUILD += $(HT_SMOKE_DIR)/tb_ht_smoke

$(HT_SMOKE_DIR)/tb_ht_smoke: dv/tb/ht_smoke/tb_ht_smoke.cpp dv/tb/ht_smoke/glc_ht_smoke_top.v \
    $(HT_SMOKE_LISTS) $(HT_SMOKE_RTL)
	@mkdir -p $(HT_SMOKE_DIR)
	{ $(VERILATOR) $(HT_SMOKE_FLAGS) --Mdir $(HT_SMOKE_DIR) -o tb_ht_smoke \
	  $(addprefix -f ,$(HT_SMOKE_LISTS)) dv/tb/ht_smoke/glc_ht_smoke_top.v \
	  $(CURDIR)/dv/tb/ht_smoke/tb_ht_smoke.cpp && $(call vl_make_quick,$(HT_SMOKE_DIR),glc_ht_smoke_top); } \
	  >$(HT_SMOKE_DIR)/build.log 2>&1 || { tail -n 30 $(HT_SMOKE_DIR)/build.log; exit 1; }

.PHONY: test-ht-smoke
test-ht-smoke: $(HT_SMOKE_DIR)/tb_ht_smoke
	$(HT_SMOKE_DIR)/tb_ht_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED)
