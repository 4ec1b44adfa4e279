# Proofs that a mutant cannot change what its unit's ports show

EQUIV_DIR = $(BUILD)/equiv

# Mutant, proof file and the files beside it
EQUIV_M30 := age.sby age_miter.sv
EQUIV_M21 := entry.sby entry_miter.sv
EQUIV_M16 := dir.sby dir_miter.sv ram_free.sv
EQUIV_M37 := pm.sby pm_miter.sv
EQUIV_ROWS := M30 M16 M37

# The tracker and directory proofs read the shared headers beside the sources
.PHONY: mutants-equiv
mutants-equiv:
	@for id in $(EQUIV_ROWS); do \
	  dir=$(EQUIV_DIR)/$$id; \
	  rm -rf $$dir; \
	  bash dv/mutants/equiv/apply.sh $$id $$dir || exit 1; \
	  case $$id in \
	    M30) files="$(EQUIV_M30)" ;; \
	    M21) files="$(EQUIV_M21)" ;; \
	    M16) files="$(EQUIV_M16)"; cp rtl/common/glc_clock_gate.v rtl/dir/glc_dir_entry.v $$dir/ ;; \
	    M37) files="$(EQUIV_M37)" ;; \
	  esac; \
	  for file in $$files; do cp dv/mutants/equiv/$$file $$dir/; done; \
	  cp rtl/glc_defines.vh rtl/dir/glc_dir_defines.vh $$dir/; \
	  set -- $$files; \
	  (cd $$dir && sby -f $$1 >sby.log 2>&1) || { echo "$$id: proof failed"; tail -n 20 $$dir/sby.log; exit 1; }; \
	  grep -h 'DONE' $$dir/sby.log | sed "s/^/$$id: /"; \
	done
