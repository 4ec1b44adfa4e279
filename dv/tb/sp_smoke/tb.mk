# Socket port bring-up bench
TESTS += test-sp-smoke

SP_SMOKE_DIR = $(BUILD)/tb_sp_smoke
SP_SMOKE_SRC = rtl/common/common.f rtl/sp/sp.f rtl/sva/sp.f

.PHONY: test-sp-smoke
test-sp-smoke:
	@mkdir -p $(BUILD)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --threads 1 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module glc_sp --Mdir $(SP_SMOKE_DIR) \
	  -o Vtb_sp_smoke -CFLAGS -O1 $(addprefix -f ,$(SP_SMOKE_SRC)) dv/tb/sp_smoke/tb_sp_smoke.cpp >$(SP_SMOKE_DIR).log 2>&1 \
	  || { cat $(SP_SMOKE_DIR).log; exit 1; }
	$(SP_SMOKE_DIR)/Vtb_sp_smoke +verilator+rand+reset+2 +verilator+seed+$(SEED) --seed=$(SEED)
