# Steps run by the team's licensed tools; included by the top Makefile

GATESYN ?= gatesyn

# Design lint of the whole design at both sizes: no latch, no combinational
# loop, no undriven or multiply driven net. The clock gate stays a black box
# because its simulation model is a latch.
elab:
	@set -e; for size in $(SIZES); do \
	  def=$$( [ $$size = pnr ] && echo -DGLC_PNR_SIZE || true ); \
	  echo "elab $(LINT_TOPS) ($$size)"; \
	  for top in $(LINT_TOPS); do \
	    $(GATESYN) lint --top $$top --rules chip --no-latches --blackbox glc_clock_gate -I rtl $$def -f $(RTL_F); \
	  done; \
	done

-include tools/synth.mk
-include tools/pnr.mk
-include tools/sva_sim.mk
-include tools/netlist.mk
