# Layout at the layout size: the gatesyn netlist placed and routed by laypnr
# under the stock OpenROAD flow scripts; included by tools.mk

LAYPNR ?= laypnr
PNR_CORES ?= 4
PNR_VARIANT ?= base
PNR_HOME := $(abspath $(BUILD))/pnr
PNR_NETLIST := $(abspath $(BUILD))/syn/pnr/glc_top/glc_top.v
pnr_dirs = $(foreach kind,logs reports results objects,$(PNR_HOME)/$(kind)/asap7/glc/$(PNR_VARIANT))

# The flow copies the netlist in place of its own synthesis when
# SYNTH_NETLIST_FILES is set
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_HOME) \
  FLOW_VARIANT=$(PNR_VARIANT) NUM_CORES=$(PNR_CORES) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(PNR_NETLIST)

.PHONY: pnr pnr-summary

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v $(LAYPNR) >/dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	@$(MAKE) --no-print-directory synth SYN_SIZE=pnr
	@rm -rf $(pnr_dirs) && mkdir -p $(PNR_HOME)
	@echo "pnr: flow log in $(PNR_HOME)/$(PNR_VARIANT).log"
	@$(pnr_flow) finish > $(PNR_HOME)/$(PNR_VARIANT).log 2>&1 || \
	  { tail -20 $(PNR_HOME)/$(PNR_VARIANT).log; echo "pnr: flow failed"; exit 1; }
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@$(PYTHON) syn/pnr_summary.py $(PNR_HOME) $(PNR_VARIANT)
