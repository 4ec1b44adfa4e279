# Link pair: two link layers through a PHY model, router models on both
# sides, at the full size and at the layout size (32-flit replay buffer)

TESTS += test-link

TB_LINK_DIR := $(BUILD)/tb_link
TB_LINK_LISTS := rtl/common/common.f rtl/link/link.f rtl/sva/link.f
TB_LINK_RTL := $(shell cat $(TB_LINK_LISTS) 2>/dev/null)
TB_LINK_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 --threads 1 -Wno-fatal -Irtl --top-module glc_link -LDFLAGS -lz
PREBUILD += $(TB_LINK_DIR)/full/tb_link $(TB_LINK_DIR)/pnr/tb_link

$(TB_LINK_DIR)/full/tb_link: dv/tb/link/tb_link.cpp $(TB_LINK_LISTS) $(TB_LINK_RTL)
	@mkdir -p $(@D)
	{ $(VERILATOR) $(TB_LINK_FLAGS) -CFLAGS "-DTB_BUF_FLITS=128" --Mdir $(@D) -o tb_link \
	  $(addprefix -f ,$(TB_LINK_LISTS)) $(CURDIR)/dv/tb/link/tb_link.cpp && $(call vl_make_unit,$(@D),glc_link); } \
	  >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(TB_LINK_DIR)/pnr/tb_link: dv/tb/link/tb_link.cpp $(TB_LINK_LISTS) $(TB_LINK_RTL)
	@mkdir -p $(@D)
	{ $(VERILATOR) $(TB_LINK_FLAGS) -DGLC_PNR_SIZE -CFLAGS "-DTB_BUF_FLITS=32" --Mdir $(@D) -o tb_link \
	  $(addprefix -f ,$(TB_LINK_LISTS)) $(CURDIR)/dv/tb/link/tb_link.cpp && $(call vl_make_unit,$(@D),glc_link); } \
	  >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

.PHONY: test-link
# The layout-size bench runs once more on a fixed seed, because its small
# replay buffer fills and drains in other patterns there
test-link: $(TB_LINK_DIR)/full/tb_link $(TB_LINK_DIR)/pnr/tb_link
	$(TB_LINK_DIR)/full/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED)
	$(TB_LINK_DIR)/pnr/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED)
	$(TB_LINK_DIR)/pnr/tb_link +verilator+rand+reset+2 +verilator+seed+1 --seed 1

# The long run (DR7): a busy link pair at a bit error rate of 1e-6 for more
# than a million cycles and a longer standby run with bit errors, outside
# make test
.PHONY: test-link-long
test-link-long: $(TB_LINK_DIR)/full/tb_link $(TB_LINK_DIR)/pnr/tb_link
	$(TB_LINK_DIR)/full/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --long
	$(TB_LINK_DIR)/pnr/tb_link +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED) --long
