# Requester tracker bring-up bench
TESTS += test-rt-smoke

RT_SMOKE_DIR = $(BUILD)/tb_rt_smoke
RT_SMOKE_SRC = rtl/common/common.f rtl/rt/rt.f rtl/sva/rt.f
PREBUILD += $(RT_SMOKE_DIR)/Vtb_rt_smoke

# The model is the push buffer bench's, so it builds at the same levels and
# takes that bench's objects from the compiler cache. When both are built
# together, the push buffer bench goes first, because two compiles of one
# file side by side both miss the cache.
$(RT_SMOKE_DIR)/Vtb_rt_smoke: | $(filter $(RT_PUSH_DIR)/Vtb_rt_push,$(MAKECMDGOALS))

$(RT_SMOKE_DIR)/Vtb_rt_smoke: dv/tb/rt_smoke/tb_rt_smoke.cpp dv/tb/rt_smoke/tb.mk $(RT_SMOKE_SRC) \
    $(shell cat $(RT_SMOKE_SRC) 2>/dev/null) $(wildcard rtl/*.vh rtl/rt/*.vh)
	@mkdir -p $(BUILD)
	{ $(VERILATOR) --cc --exe --threads 1 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl -DGLC_PNR_SIZE --top-module glc_rt --Mdir $(RT_SMOKE_DIR) \
	  -o Vtb_rt_smoke -CFLAGS -DGLC_PNR_SIZE $(addprefix -f ,$(RT_SMOKE_SRC)) \
	  dv/tb/rt_smoke/tb_rt_smoke.cpp && $(call vl_make_unit,$(RT_SMOKE_DIR),glc_rt); } \
	  >$(RT_SMOKE_DIR).log 2>&1 || { cat $(RT_SMOKE_DIR).log; exit 1; }

.PHONY: test-rt-smoke
test-rt-smoke: $(RT_SMOKE_DIR)/Vtb_rt_smoke
	$(RT_SMOKE_DIR)/Vtb_rt_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED)
