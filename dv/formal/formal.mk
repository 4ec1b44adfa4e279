# Proofs of each unit's key properties, side by side

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 300

# Proofs as unit (the .sby file) and task, longest first
FORMAL_PROOFS := \
  regs:prove regs:map regs:cover rtr:cover_in ht_pool:prove push:cover \
  push:issue push:prove rtr:in_link push:bucket rtr:in_inject ht_pool:cover \
  rtr:cover_credit link:prove rtr:credit_link link:cover rtr:credit_ej \
  pm:prove pm:cover rtr:age rtr:cover_age

.PHONY: formal
formal:
	@FORMAL_DIR=$(FORMAL_DIR) FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  sh dv/formal/run_proofs.sh $(FORMAL_PROOFS)
