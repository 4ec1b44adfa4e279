# Synthesis at the slow corner with gatesyn; included by tools.mk

PYTHON ?= python3
SYN_BUILD := $(BUILD)/syn
SYN_SDC := syn/constraints.sdc
SYN_UNITS := sp rt ht dir push msg rtr link regs pm

# full or pnr
SYN_SIZE ?= full
syn_defines = -DGLC_USE_MACROS $(call size_def,$(SYN_SIZE))

# At the layout size the two trackers keep their submodules, so that the
# layout and the equivalence check can take them module by module. The
# modules of SYN_KEEP are built in the unit's run, each alone with the ports
# of its text. The line buffers (SYN_APART) hold some 35,000 flops of RAM
# each, which eqcheck proves only with the stages of their own synthesis, so
# they are built in runs of their own and their netlists are added to the
# unit's.
SYN_KEEP_ht := glc_ht_alloc glc_ht_data glc_ht_entry glc_ht_free glc_ht_inbound glc_ht_push glc_ht_sched
SYN_KEEP_rt := glc_rt_ack_out glc_rt_alloc glc_rt_dat_out glc_rt_errlog glc_rt_home_in glc_rt_linebuf \
  glc_rt_push glc_rt_snoop glc_rt_sock_out glc_rt_table
SYN_APART_ht := glc_ht_lbuf
SYN_APART_rt := glc_rt_linebuf
syn_layout = $(filter pnr,$(SYN_SIZE))
syn_apart = $(if $(syn_layout),$(SYN_APART_$(1)))
syn_keep = $(if $(syn_layout),$(addprefix -K,$(filter-out $(SYN_APART_$(1)),$(SYN_KEEP_$(1)))) \
  $(addprefix -B,$(SYN_APART_$(1))))

# Units whose RTL is committed; the rest are named and skipped
syn_present = $(foreach unit,$(SYN_UNITS),$(if $(wildcard rtl/$(unit)/glc_$(unit).v),$(unit)))
syn_missing = $(filter-out $(syn_present),$(SYN_UNITS))

# gatesyn_run TOP FOLDER FILES [WORDS]: synthesize one top, keep its exit status
define gatesyn_run
rm -rf $(2) && mkdir -p $(2) && \
{ $(GATESYN) tools/synth.tcl $(1) $(2) $(SYN_SDC) $(syn_defines) -Irtl $(4) $(3) \
    > $(2)/synth.log 2>&1; echo $$? > $(2)/status; } ; \
echo "synth $(1) ($(SYN_SIZE)): exit $$(cat $(2)/status)"
endef

# syn_unit UNIT FOLDER: the unit's run, then the runs of its modules built
# apart, whose netlists are added to the unit's. The unit's status is that of
# the first run that failed.
define syn_unit
$(call gatesyn_run,glc_$(1),$(2),rtl/common/common.f rtl/$(1)/$(1).f,$(call syn_keep,$(1))) \
$(foreach module,$(call syn_apart,$(1)), && \
  $(call gatesyn_run,$(module),$(2)/$(module),rtl/common/common.f rtl/$(1)/$(1).f) && \
  if [ "$$(cat $(2)/status)" = 0 ]; then \
    if [ "$$(cat $(2)/$(module)/status)" = 0 ]; then cat $(2)/$(module)/$(module).v >>$(2)/glc_$(1).v; \
    else cp $(2)/$(module)/status $(2)/status; fi; \
  fi)
endef

.PHONY: synth synth-units

synth:
	@$(call gatesyn_run,glc_top,$(SYN_BUILD)/$(SYN_SIZE)/glc_top,$(RTL_F))
	@$(PYTHON) tools/synth_summary.py $(SYN_BUILD)/$(SYN_SIZE)/top.txt \
	  $(SYN_BUILD)/$(SYN_SIZE)/glc_top

synth-units:
	@$(foreach unit,$(syn_missing),echo "synth glc_$(unit): skipped, no RTL";)
	@$(foreach unit,$(syn_present),$(call syn_unit,$(unit),$(SYN_BUILD)/$(SYN_SIZE)/glc_$(unit));)
	@$(PYTHON) tools/synth_summary.py $(SYN_BUILD)/$(SYN_SIZE)/units.txt \
	  $(foreach unit,$(syn_present),$(SYN_BUILD)/$(SYN_SIZE)/glc_$(unit) \
	    $(foreach module,$(call syn_apart,$(unit)),$(SYN_BUILD)/$(SYN_SIZE)/glc_$(unit)/$(module)))
