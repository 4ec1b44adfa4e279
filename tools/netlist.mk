# Checks of the layout-size netlists: eqcheck against the RTL, and runs of
# the synthesized netlist in poppy; included by tools.mk

EQCHECK ?= eqcheck
POPPY ?= poppy
EQ_BUILD := $(BUILD)/equiv
EQ_DEFINES := -D GLC_USE_MACROS -D GLC_PNR_SIZE
export EQ_WALL ?= 3600
export EQ_THREADS ?= 3

# The synthesized netlist and its stages come from make synth SYN_SIZE=pnr
GATE_SYN_DIR := $(SYN_BUILD)/pnr/glc_top
GATE_NETLIST ?= $(GATE_SYN_DIR)/glc_top.v
GATE_STAGES ?= $(GATE_SYN_DIR)/stages
GATE_CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACRO_MODELS := rtl/common/macros/glc_macro_sp_model.v rtl/common/macros/glc_macro_rf_model.v \
  $(sort $(wildcard rtl/common/macros/fakeram7_*.v rtl/common/macros/fakeregfile_*.v))
GATE_RTL := $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f' 2>/dev/null) tools/synth.tcl tools/synth.mk $(SYN_SDC)

$(GATE_SYN_DIR)/glc_top.v: $(GATE_RTL)
	@$(MAKE) --no-print-directory synth SYN_SIZE=pnr
	@test "$$(cat $(GATE_SYN_DIR)/status)" = 0

# Unit by unit, for when the whole top is too large for one proof: each unit
# of make synth-units SYN_SIZE=pnr against its own RTL, then the top's wiring
# and clock gates with every unit kept as a box on both sides. Every check
# runs, and the target fails unless all are proved.
EQ_UNITS := $(SYN_UNITS)
EQ_UNIT_BOXES := $(foreach unit,$(EQ_UNITS),glc_$(unit))
GATE_BOXED_DIR := $(SYN_BUILD)/pnr/glc_top_boxed

define unit_netlist_rule
$(SYN_BUILD)/pnr/glc_$(1)/glc_$(1).v: $(GATE_RTL)
	@$$(MAKE) --no-print-directory synth-units SYN_SIZE=pnr SYN_UNITS=$(1)
	@test "$$$$(cat $(SYN_BUILD)/pnr/glc_$(1)/status)" = 0
endef
$(foreach unit,$(EQ_UNITS),$(eval $(call unit_netlist_rule,$(unit))))

$(GATE_BOXED_DIR)/glc_top.v: $(GATE_RTL)
	@rm -rf $(GATE_BOXED_DIR) && mkdir -p $(GATE_BOXED_DIR)
	@$(GATESYN) tools/synth.tcl glc_top $(GATE_BOXED_DIR) $(SYN_SDC) -DGLC_USE_MACROS -DGLC_PNR_SIZE -Irtl \
	  $(addprefix -B,$(EQ_UNIT_BOXES)) $(RTL_F) >$(GATE_BOXED_DIR)/synth.log 2>&1; \
	  status=$$?; echo "synth glc_top with unit boxes (pnr): exit $$status"; exit $$status

# eq_unit KIND UNIT NETLIST [ENV]: one unit's netlist against its RTL. A unit
# that keeps its submodules is checked module by module: each module alone,
# with the modules below it as boxes, then the unit with all of them as boxes
# on both sides. Every module takes the unit's own clk and rst_n, so the
# proofs hold together under the same reset. A module built apart has the
# stages of its own run as hints, while those built in the unit's run are
# proved without, because the stages of that run are those of the unit.
eq_modules = $(filter-out $(EQ_INSIDE_$(1)),$(sort $(SYN_KEEP_$(1)) $(SYN_APART_$(1))))

# Kept modules that are checked inside their unit's job instead of alone.
# The registers of glc_rt_table run on the four bank clocks that the unit
# gates from clk and passes in, and eqcheck gives no answer on that module
# alone with free registers. Inside the unit the bank clocks come from their
# gates, and every output of the unit is compared with the table's logic in
# place. Its hit_open outputs feed only the checkers and are not compared.
EQ_INSIDE_rt := glc_rt_table
eq_unit = status=0; folder=$(SYN_BUILD)/pnr/glc_$(2); \
  for module in $(call eq_modules,$(2)); do \
    stages=-; [ -d $$folder/$$module/stages ] && stages=$$folder/$$module/stages; \
    boxes=$$(echo " $(call eq_modules,$(2)) " | sed -e "s/ $$module / /"); \
    GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_BLACKBOXES="$$boxes" $(4) \
      sh tools/equiv.sh $(1)-$$module $$module $(3) $$stages $(EQ_BUILD)/$(1)-$$module \
      $(EQ_DEFINES) -I rtl -f rtl/common/common.f -f rtl/$(2)/$(2).f || status=1; \
  done; \
  GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_BLACKBOXES="$(call eq_modules,$(2))" $(4) \
    sh tools/equiv.sh $(1)-glc_$(2) glc_$(2) $(3) $$folder/stages $(EQ_BUILD)/$(1)-glc_$(2) \
    $(EQ_DEFINES) -I rtl -f rtl/common/common.f -f rtl/$(2)/$(2).f || status=1; \
  exit $$status

# The routed netlist of each unit from make pnr, with the stages of the
# synthesis run that it was placed from
ROUTED_DIR = $(BUILD)/pnr/results/asap7/glc_$(1)/$(or $(PNR_VARIANT),base)
ROUTED_IGNORED := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R
ROUTED_ENV := EQ_IGNORED_CELLS="$(ROUTED_IGNORED)"

# A unit that keeps its submodules is checked on a copy of its routed
# netlist in which module_pins.py has put back the inputs of kept modules
# that laypnr left on a net without a driver (only pins that nothing inside
# the module reads). It compares with 1_2_yosys.v, the netlist that the
# layout started from, and fails on any such pin that it cannot place.
EQ_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(addprefix $(EQ_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(sort $(wildcard $(EQ_LIB_DIR)/fakeram7_*.lib $(EQ_LIB_DIR)/fakeregfile_*.lib))
routed_netlist = $(if $(SYN_KEEP_$(1)),$(EQ_BUILD)/routed-glc_$(1).v,$(call ROUTED_DIR,$(1))/6_final.v)
routed_pins = $(if $(SYN_KEEP_$(1)),mkdir -p $(EQ_BUILD) && \
  $(PYTHON) tools/module_pins.py $(call ROUTED_DIR,$(1))/6_final.v $(call ROUTED_DIR,$(1))/1_2_yosys.v \
  glc_$(1) $(EQ_BUILD)/routed-glc_$(1).v $(EQ_LIBS) || \
  { echo "equiv routed-glc_$(1): error (the module pins of the routed netlist could not be mended)"; exit 1; },true)

define unit_equiv_rule
.PHONY: equiv-synth-$(1) equiv-routed-$(1)
equiv-synth-$(1): $(SYN_BUILD)/pnr/glc_$(1)/glc_$(1).v
	@$$(call eq_unit,synth,$(1),$(SYN_BUILD)/pnr/glc_$(1)/glc_$(1).v)

equiv-routed-$(1):
	@if [ ! -f $(call ROUTED_DIR,$(1))/6_final.v ]; then \
	  echo "equiv routed-glc_$(1): error (no routed netlist at $(call ROUTED_DIR,$(1))/6_final.v, run make pnr)"; \
	  exit 1; fi
	@$$(call routed_pins,$(1))
	@$$(call eq_unit,routed,$(1),$(call routed_netlist,$(1)),$(ROUTED_ENV))
endef
$(foreach unit,$(EQ_UNITS),$(eval $(call unit_equiv_rule,$(unit))))

.PHONY: equiv-synth equiv-synth-units equiv-routed equiv-top-wiring gate-reset

equiv-synth: $(GATE_NETLIST)
	@GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) sh tools/equiv.sh synth-glc_top glc_top $(GATE_NETLIST) \
	  $(GATE_STAGES) $(EQ_BUILD)/synth $(EQ_DEFINES) -I rtl -f $(RTL_F)

equiv-top-wiring: $(GATE_BOXED_DIR)/glc_top.v
	@GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQ_BLACKBOXES="$(EQ_UNIT_BOXES)" sh tools/equiv.sh synth-glc_top-wiring \
	  glc_top $(GATE_BOXED_DIR)/glc_top.v $(GATE_BOXED_DIR)/stages $(EQ_BUILD)/top-wiring \
	  $(EQ_DEFINES) -I rtl -f $(RTL_F)

# Every check runs, and the target fails unless all are proved
equiv-synth-units:
	@status=0; \
	for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory equiv-synth-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory equiv-top-wiring || status=1; \
	exit $$status

# The layout's units of PNR_UNITS, then the top's wiring as above, which the
# unit-by-unit layout leaves to this check
equiv-routed:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-routed-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory equiv-top-wiring || status=1; \
	exit $$status

# Four-state run of the synthesized netlist with the platform's cell models,
# whose sequential cells start at x, and the macro models of the repository
GATE_CELLS_4STATE := $(addprefix $(GATE_CELL_MODELS)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)

gate-reset: $(GATE_NETLIST)
	@mkdir -p $(BUILD)/gate_reset
	$(POPPY) sim -nospecify --threads 1 +incdir+rtl --top glc_gate_reset_tb --seed $(SEED) \
	  dv/tb/gate/glc_gate_reset_tb.sv $(GATE_NETLIST) $(GATE_CELLS_4STATE) $(GATE_MACRO_MODELS)

# Plane harness on the netlist, built by poppy verilate: Verilator itself
# needs more memory than a shared machine has for a netlist of this size.
# The platform's sequential cells take their data through the delayed nets
# of their timing checks, which this build ignores, so the flip-flops come
# from the platform's dff.v and the clock gate from the repository's model.
# Every register and macro word starts random.
GATE_VERILATE ?= $(POPPY) verilate
GATE_HARNESS := $(BUILD)/glc_harness_gate
GATE_HARNESS_OBJ := $(BUILD)/harness_gate
GATE_CELLS_2STATE := $(addprefix $(GATE_CELL_MODELS)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v dff.v) rtl/common/macros/ICGx1_ASAP7_75t_R.v
GATE_JOBS ?= 2

.PHONY: gate-harness gate-plane gate-latency
gate-harness: $(GATE_HARNESS)

$(GATE_HARNESS): $(GATE_NETLIST) $(wildcard dv/harness/*.cpp dv/harness/*.h dv/ref/*.cpp dv/ref/*.h) \
  $(GATE_MACRO_MODELS) rtl/sva/top_reset_sva.sv tools/netlist.mk
	@rm -rf $(GATE_HARNESS_OBJ) && mkdir -p $(GATE_HARNESS_OBJ)
	$(GATE_VERILATE) --cc --exe --top-module glc_top -Irtl +incdir+rtl $(GATE_NETLIST) $(GATE_CELLS_2STATE) \
	  $(GATE_MACRO_MODELS) rtl/sva/top_reset_sva.sv --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(GATE_HARNESS_OBJ) -o glc_harness_gate \
	  -CFLAGS "$(HARNESS_CFLAGS) -DGLC_NETLIST -DGLC_PNR_SIZE" -LDFLAGS -lz \
	  $(abspath $(wildcard dv/harness/*.cpp dv/ref/*.cpp)) >$(GATE_HARNESS_OBJ)/verilate.log 2>&1 || \
	  { tail -n 20 $(GATE_HARNESS_OBJ)/verilate.log; exit 1; }
	$(call vl_make,$(GATE_HARNESS_OBJ),glc_top) -j $(GATE_JOBS) OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
	cp $(GATE_HARNESS_OBJ)/glc_harness_gate $@.new
	mv -f $@.new $@

gate-plane: $(GATE_HARNESS)
	$(GATE_HARNESS) $(call harness_args,plane2) --seed $(SEED)

gate-latency: $(GATE_HARNESS)
	$(GATE_HARNESS) $(call harness_args,latency) --seed $(SEED)
