# Proofs of each unit's key properties at the layout size, side by side

FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 600

# Proofs as unit (the .sby file) and task
FORMAL_PROOFS := \
  link:prove link:cover \
  rtr:age rtr:credit_link rtr:credit_ej rtr:in_link rtr:in_inject \
  rtr:cover_age rtr:cover_credit rtr:cover_in \
  push:prove push:cover \
  pm:prove pm:cover \
  ht_pool:prove ht_pool:cover \
  regs:prove regs:map regs:cover

.PHONY: formal
formal:
	@FORMAL_DIR=$(FORMAL_DIR) FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  sh dv/formal/run_proofs.sh $(FORMAL_PROOFS)
