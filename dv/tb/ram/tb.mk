# RAM wrappers against a reference array, built once with the behavioral
# arrays and once with the macro models

TESTS += test-ram

TB_RAM_DIR := $(BUILD)/tb_ram
TB_RAM_RTL := rtl/common/glc_ram_1rw.v rtl/common/glc_ram_1r1w.v dv/tb/ram/tb_ram_top.v
TB_RAM_MACROS := $(shell cat rtl/common/macros/macros.f 2>/dev/null)
TB_RAM_FLAGS := --cc --exe --assert --x-assign unique --x-initial unique \
  -O1 --threads 1 -Wno-fatal -Irtl --top-module tb_ram_top
PREBUILD += $(TB_RAM_DIR)/flops/tb_ram $(TB_RAM_DIR)/macros/tb_ram

$(TB_RAM_DIR)/flops/tb_ram: dv/tb/ram/tb_ram.cpp $(TB_RAM_RTL)
	@mkdir -p $(@D)
	{ $(VERILATOR) $(TB_RAM_FLAGS) --Mdir $(@D) -o tb_ram $(TB_RAM_RTL) \
	  $(CURDIR)/dv/tb/ram/tb_ram.cpp && $(call vl_make,$(@D),tb_ram_top); } \
	  >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(TB_RAM_DIR)/macros/tb_ram: dv/tb/ram/tb_ram.cpp $(TB_RAM_RTL) $(TB_RAM_MACROS)
	@mkdir -p $(@D)
	{ $(VERILATOR) $(TB_RAM_FLAGS) -DGLC_USE_MACROS -CFLAGS -DTB_MACROS --Mdir $(@D) -o tb_ram \
	  -f rtl/common/macros/macros.f $(TB_RAM_RTL) \
	  $(CURDIR)/dv/tb/ram/tb_ram.cpp && $(call vl_make,$(@D),tb_ram_top); } \
	  >$(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

.PHONY: test-ram
test-ram: $(TB_RAM_DIR)/flops/tb_ram $(TB_RAM_DIR)/macros/tb_ram
	$(TB_RAM_DIR)/flops/tb_ram +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED)
	$(TB_RAM_DIR)/macros/tb_ram +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed $(SEED)
