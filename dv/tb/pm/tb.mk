# Power manager unit test
TESTS += test-pm

PM_TB_DIR := $(BUILD)/tb_pm
PM_TB_SRC := dv/tb/pm/tb_pm.cpp
PM_TB_LISTS := rtl/pm/pm.f
PM_TB_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_pm \
  -f rtl/pm/pm.f rtl/sva/pm_sva.sv
PREBUILD += $(PM_TB_DIR)/Vglc_pm

$(PM_TB_DIR)/Vglc_pm: $(PM_TB_SRC) rtl/pm/glc_pm.v rtl/sva/pm_sva.sv rtl/glc_defines.vh dv/tb/pm/tb.mk
	@mkdir -p $(PM_TB_DIR)
	$(VERILATOR) $(PM_TB_FLAGS) -Mdir $(PM_TB_DIR) $(abspath $(PM_TB_SRC))
	$(call vl_make_quick,$(PM_TB_DIR),glc_pm)

.PHONY: test-pm
test-pm: $(PM_TB_DIR)/Vglc_pm
	$(PM_TB_DIR)/Vglc_pm +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
