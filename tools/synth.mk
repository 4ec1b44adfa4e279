# Synthesis at the slow corner with gatesyn; included by tools.mk

PYTHON ?= python3
SYN_BUILD := $(BUILD)/syn
SYN_SDC := syn/constraints.sdc
SYN_UNITS := sp rt ht dir push msg rtr link regs pm

# full or pnr
SYN_SIZE ?= full
syn_defines = -DGLC_USE_MACROS $(call size_def,$(SYN_SIZE))

# Units whose RTL is committed; the rest are named and skipped
syn_present = $(foreach unit,$(SYN_UNITS),$(if $(wildcard rtl/$(unit)/glc_$(unit).v),$(unit)))
syn_missing = $(filter-out $(syn_present),$(SYN_UNITS))

# gatesyn_run TOP FOLDER FILES: synthesize one top, keep its exit status
define gatesyn_run
rm -rf $(2) && mkdir -p $(2) && \
{ $(GATESYN) tools/synth.tcl $(1) $(2) $(SYN_SDC) $(syn_defines) -Irtl $(3) \
    > $(2)/synth.log 2>&1; echo $$? > $(2)/status; } ; \
echo "synth $(1) ($(SYN_SIZE)): exit $$(cat $(2)/status)"
endef

.PHONY: synth synth-units

synth:
	@$(call gatesyn_run,glc_top,$(SYN_BUILD)/$(SYN_SIZE)/glc_top,$(RTL_F))
	@$(PYTHON) tools/synth_summary.py $(SYN_BUILD)/$(SYN_SIZE)/top.txt \
	  $(SYN_BUILD)/$(SYN_SIZE)/glc_top

synth-units:
	@$(foreach unit,$(syn_missing),echo "synth glc_$(unit): skipped, no RTL";)
	@$(foreach unit,$(syn_present),$(call gatesyn_run,glc_$(unit),$(SYN_BUILD)/$(SYN_SIZE)/glc_$(unit),rtl/common/common.f rtl/$(unit)/$(unit).f);)
	@$(PYTHON) tools/synth_summary.py $(SYN_BUILD)/$(SYN_SIZE)/units.txt \
	  $(foreach unit,$(syn_present),$(SYN_BUILD)/$(SYN_SIZE)/glc_$(unit))
