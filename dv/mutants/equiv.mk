# Proofs that the waived mutants cannot change what a unit's ports show

EQUIV_DIR = $(BUILD)/equiv

.PHONY: mutants-equiv
mutants-equiv:
	@rm -rf $(EQUIV_DIR)/M30
	@bash dv/mutants/equiv/apply.sh M30 $(EQUIV_DIR)/M30
	@cp dv/mutants/equiv/age_miter.sv dv/mutants/equiv/age.sby $(EQUIV_DIR)/M30/
	cd $(EQUIV_DIR)/M30 && sby -f age.sby >sby.log 2>&1 || { tail -n 20 sby.log; exit 1; }
	@grep -h "DONE" $(EQUIV_DIR)/M30/age_*/logfile.txt
