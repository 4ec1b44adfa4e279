# Push engine unit test against its own model, with the bound checker

TESTS += test-push

TB_PUSH_DIR := $(BUILD)/tb_push
TB_PUSH_LISTS := rtl/push/push.f rtl/sva/push.f
TB_PUSH_GATE := rtl/common/glc_clock_gate.v
TB_PUSH_RTL := $(shell cat $(TB_PUSH_LISTS) 2>/dev/null) $(TB_PUSH_GATE) rtl/glc_defines.vh
TB_PUSH_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 --threads 1 -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_push
TB_PUSH_CYCLES ?= 200000
PREBUILD += $(TB_PUSH_DIR)/tb_push

$(TB_PUSH_DIR)/tb_push: dv/tb/push/tb_push.cpp dv/tb/push/tb.mk $(TB_PUSH_LISTS) $(TB_PUSH_RTL)
	@mkdir -p $(@D)
	{ $(VERILATOR) $(TB_PUSH_FLAGS) --Mdir $(@D) -o tb_push $(TB_PUSH_GATE) $(addprefix -f ,$(TB_PUSH_LISTS)) \
	  $(CURDIR)/dv/tb/push/tb_push.cpp && $(call vl_make_unit,$(@D),glc_push); } \
	  >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

.PHONY: test-push
test-push: $(TB_PUSH_DIR)/tb_push
	$(TB_PUSH_DIR)/tb_push +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) \
	  --cycles $(TB_PUSH_CYCLES)
