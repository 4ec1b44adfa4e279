# Requester tracker push buffer bench
TESTS += test-rt-push

RT_PUSH_DIR = $(BUILD)/tb_rt_push
RT_PUSH_SRC = rtl/common/common.f rtl/rt/rt.f rtl/sva/rt.f
PREBUILD += $(RT_PUSH_DIR)/Vtb_rt_push

$(RT_PUSH_DIR)/Vtb_rt_push: dv/tb/rt_push/tb_rt_push.cpp dv/tb/rt_push/tb.mk $(RT_PUSH_SRC) \
    $(shell cat $(RT_PUSH_SRC) 2>/dev/null) $(wildcard rtl/*.vh rtl/rt/*.vh)
	@mkdir -p $(BUILD)
	{ $(VERILATOR) --cc --exe --threads 1 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl -DGLC_PNR_SIZE --top-module glc_rt --Mdir $(RT_PUSH_DIR) \
	  -o Vtb_rt_push -CFLAGS -DGLC_PNR_SIZE $(addprefix -f ,$(RT_PUSH_SRC)) \
	  dv/tb/rt_push/tb_rt_push.cpp && $(call vl_make_unit,$(RT_PUSH_DIR),glc_rt); } \
	  >$(RT_PUSH_DIR).log 2>&1 || { cat $(RT_PUSH_DIR).log; exit 1; }

.PHONY: test-rt-push
test-rt-push: $(RT_PUSH_DIR)/Vtb_rt_push
	$(RT_PUSH_DIR)/Vtb_rt_push +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED)
