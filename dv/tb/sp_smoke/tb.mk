# Socket port bring-up bench
TESTS += test-sp-smoke

SP_SMOKE_DIR = $(BUILD)/tb_sp_smoke
SP_SMOKE_SRC = rtl/common/common.f rtl/sp/sp.f rtl/sva/sp.f
PREBUILD += $(SP_SMOKE_DIR)/Vtb_sp_smoke

$(SP_SMOKE_DIR)/Vtb_sp_smoke: dv/tb/sp_smoke/tb_sp_smoke.cpp dv/tb/sp_smoke/tb.mk $(SP_SMOKE_SRC) \
    $(shell cat $(SP_SMOKE_SRC) 2>/dev/null) $(wildcard rtl/*.vh rtl/sp/*.vh)
	@mkdir -p $(BUILD)
	{ $(VERILATOR) --cc --exe --threads 1 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_sp --Mdir $(SP_SMOKE_DIR) \
	  -o Vtb_sp_smoke $(addprefix -f ,$(SP_SMOKE_SRC)) dv/tb/sp_smoke/tb_sp_smoke.cpp \
	  && $(call vl_make_quick,$(SP_SMOKE_DIR),glc_sp); } \
	  >$(SP_SMOKE_DIR).log 2>&1 || { cat $(SP_SMOKE_DIR).log; exit 1; }

.PHONY: test-sp-smoke
test-sp-smoke: $(SP_SMOKE_DIR)/Vtb_sp_smoke
	$(SP_SMOKE_DIR)/Vtb_sp_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED)
