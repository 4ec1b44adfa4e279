# Proofs of each unit's key properties at the layout size, side by side

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 900

# Proofs as unit (the .sby file) and task, longest first
FORMAL_PROOFS := \
  link:prove push:prove push:bucket ht_pool:prove rtr:in_link rtr:in_inject link:cover \
  rtr:credit_link push:issue rtr:cover_in rtr:age rtr:credit_ej \
  rtr:cover_age rtr:cover_credit push:cover pm:prove pm:cover \
  ht_pool:cover regs:prove regs:map regs:cover

.PHONY: formal
formal:
	@FORMAL_DIR=$(FORMAL_DIR) FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  sh dv/formal/run_proofs.sh $(FORMAL_PROOFS)
