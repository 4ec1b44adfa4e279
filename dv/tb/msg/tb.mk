# Message layer unit test, at both sizes
TESTS += test-msg

MSG_TB_SRC := dv/tb/msg/tb_msg.cpp
MSG_TB_RTL := -f rtl/common/common.f -f rtl/msg/msg.f -f rtl/sva/msg.f
MSG_TB_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_msg
PREBUILD += $(BUILD)/tb_msg/full/Vglc_msg $(BUILD)/tb_msg/pnr/Vglc_msg

$(BUILD)/tb_msg/full/Vglc_msg: $(MSG_TB_SRC) $(wildcard rtl/msg/*.v rtl/sva/msg_*.sv rtl/common/*.v)
	mkdir -p $(dir $@)
	$(VERILATOR) $(MSG_TB_FLAGS) --Mdir $(BUILD)/tb_msg/full $(MSG_TB_RTL) $(abspath $(MSG_TB_SRC))
	$(call vl_make_quick,$(BUILD)/tb_msg/full,glc_msg)

$(BUILD)/tb_msg/pnr/Vglc_msg: $(MSG_TB_SRC) $(wildcard rtl/msg/*.v rtl/sva/msg_*.sv rtl/common/*.v)
	mkdir -p $(dir $@)
	$(VERILATOR) $(MSG_TB_FLAGS) -DGLC_PNR_SIZE -CFLAGS -DGLC_PNR_SIZE --Mdir $(BUILD)/tb_msg/pnr \
	  $(MSG_TB_RTL) $(abspath $(MSG_TB_SRC))
	$(call vl_make_quick,$(BUILD)/tb_msg/pnr,glc_msg)

.PHONY: test-msg
test-msg: $(BUILD)/tb_msg/full/Vglc_msg $(BUILD)/tb_msg/pnr/Vglc_msg
	$(BUILD)/tb_msg/full/Vglc_msg +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
	$(BUILD)/tb_msg/pnr/Vglc_msg +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
