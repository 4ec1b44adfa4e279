# Layout at the layout size, unit by unit: each unit's gatesyn netlist placed
# and routed by laypnr under the stock OpenROAD flow scripts; included by
# tools.mk

LAYPNR ?= laypnr
PNR_CORES ?= 3
PNR_VARIANT ?= base
PNR_UNITS ?= pm regs link push sp dir msg rtr rt ht
PNR_HOME := $(abspath $(BUILD))/pnr
pnr_exe = $(shell command -v $(LAYPNR))
pnr_netlist = $(abspath $(SYN_BUILD))/pnr/glc_$(1)/glc_$(1).v
pnr_dirs = $(foreach kind,logs reports results objects,$(PNR_HOME)/$(kind)/asap7/glc_$(1)/$(2))

# The trackers keep their submodules through the layout (pnr_modules.tcl)
pnr_keep_ht := PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_modules.tcl
pnr_keep_rt := PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_modules.tcl

# pnr_flow UNIT VARIANT: the flow's make for one unit. The flow copies the
# netlist in place of its own synthesis when SYNTH_NETLIST_FILES is set.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk GLC_UNIT=$(1) WORK_HOME=$(PNR_HOME) \
  FLOW_VARIANT=$(2) NUM_CORES=$(PNR_CORES) \
  OPENROAD_EXE=$(pnr_exe) SYNTH_NETLIST_FILES=$(call pnr_netlist,$(1)) \
  $(pnr_keep_$(1))

pnr_check = test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }; \
  command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }

.PHONY: pnr pnr-summary pnr-trees pnr-trees-summary

# Every unit of PNR_UNITS is laid out in turn, one flow at a time, and the
# target fails if any flow or the summary fails
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

pnr-summary:
	@$(PYTHON) syn/pnr_summary.py $(PNR_HOME) $(PNR_VARIANT) $(PNR_UNITS)

# Each unit's own clock tree, for the figure of tree_insertion_delay in the
# constraints. The port clock is put at the edge of clk here, because laypnr
# lets a tree wait for a later port clock (CTS-0961), and the flow stops
# after clock tree synthesis without repair.
PNR_TREE_SDC := $(PNR_HOME)/trees/constraints.sdc

pnr-trees:
	@mkdir -p $(dir $(PNR_TREE_SDC))
	@sed -e 's/^set tree_insertion_delay .*/set tree_insertion_delay 0/' syn/constraints.sdc >$(PNR_TREE_SDC)
	@grep -q '^set tree_insertion_delay 0$$' $(PNR_TREE_SDC) || { echo "pnr-trees: no tree_insertion_delay"; exit 1; }
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-tree-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-trees-summary || status=1; \
	exit $$status

pnr-trees-summary:
	@$(PYTHON) syn/pnr_summary.py --trees $(PNR_HOME) trees $(PNR_UNITS)

define pnr_unit_rule
.PHONY: pnr-$(1) pnr-tree-$(1)
pnr-$(1): $(SYN_BUILD)/pnr/glc_$(1)/glc_$(1).v
	@$(pnr_check)
	@rm -rf $(call pnr_dirs,$(1),$(PNR_VARIANT)) && mkdir -p $(PNR_HOME)
	@echo "pnr glc_$(1): flow log in $(PNR_HOME)/glc_$(1).log"
	@start=$$$$(date +%s); \
	$(call pnr_flow,$(1),$(PNR_VARIANT)) finish >$(PNR_HOME)/glc_$(1).log 2>&1 || \
	  { tail -20 $(PNR_HOME)/glc_$(1).log; echo "pnr glc_$(1): flow failed"; exit 1; }; \
	echo "pnr glc_$(1): flow finished in $$$$(( $$$$(date +%s) - start )) s"

pnr-tree-$(1): $(SYN_BUILD)/pnr/glc_$(1)/glc_$(1).v
	@$(pnr_check)
	@rm -rf $(call pnr_dirs,$(1),trees) && mkdir -p $(PNR_HOME)
	@start=$$$$(date +%s); \
	$(call pnr_flow,$(1),trees) SDC_FILE=$(PNR_TREE_SDC) SKIP_CTS_REPAIR_TIMING=1 cts \
	  >$(PNR_HOME)/glc_$(1)-trees.log 2>&1 || \
	  { tail -20 $(PNR_HOME)/glc_$(1)-trees.log; echo "pnr glc_$(1): clock tree failed"; exit 1; }; \
	echo "pnr glc_$(1): clock tree in $$$$(( $$$$(date +%s) - start )) s"
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call pnr_unit_rule,$(unit))))
