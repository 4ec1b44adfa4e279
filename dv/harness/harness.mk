# Plane harness: several bridge instances, socket models and PHYs in one process

HARNESS := $(BUILD)/glc_harness
HARNESS_OBJ := $(BUILD)/harness
HARNESS_SOURCES := $(sort $(wildcard dv/harness/*.cpp dv/ref/*.cpp))
HARNESS_HEADERS := $(wildcard dv/harness/*.h dv/ref/*.h)
HARNESS_RTL := $(shell find rtl -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' 2>/dev/null)
HARNESS_SVA := $(foreach f,$(sort $(wildcard rtl/sva/*.f)),-f $(f))

# Features that the design does not have yet print as "not built"
HARNESS_PUSH_BUILT ?= 0
HARNESS_STANDBY_BUILT ?= 0
HARNESS_GATING_BUILT ?= 0
HARNESS_CFLAGS := -O1 -std=c++17 -DGLC_PUSH_BUILT=$(HARNESS_PUSH_BUILT) \
  -DGLC_STANDBY_BUILT=$(HARNESS_STANDBY_BUILT) -DGLC_GATING_BUILT=$(HARNESS_GATING_BUILT)

.PHONY: harness
PREBUILD += harness
harness: $(HARNESS)

$(HARNESS): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_RTL) dv/harness/harness.mk
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module glc_top -Irtl +incdir+rtl \
	  -f $(RTL_F) $(HARNESS_SVA) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(HARNESS_OBJ) -o glc_harness \
	  -CFLAGS "$(HARNESS_CFLAGS)" -LDFLAGS -lz \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  $(abspath $(HARNESS_SOURCES))
	cp $(HARNESS_OBJ)/glc_harness $@

# Each test runs the harness once with the arguments kept in dv/tests/cases
harness_args = $(shell cat dv/tests/cases/harness-$(1).args)

TESTS += test-plane2 test-plane4 test-plane8 test-plane-reset test-latency
TESTS += test-dr1 test-dr2 test-dr3 test-dr4 test-dr5 test-dr11 test-dr11-8 test-top-regs
TESTS += test-harness-standin
TESTS += test-r1 test-r2-upgrade test-r3 test-model-fix-a test-model-fix-b test-model-pipeline

.PHONY: test-plane2 test-plane4 test-plane8 test-plane-reset test-latency
.PHONY: test-dr1 test-dr2 test-dr3 test-dr4 test-dr5 test-dr11 test-dr11-8 test-top-regs
.PHONY: test-harness-standin
.PHONY: test-r1 test-r2-upgrade test-r3 test-model-fix-a test-model-fix-b test-model-pipeline

test-plane2: $(HARNESS)
	$(HARNESS) $(call harness_args,plane2) --seed $(SEED)

test-plane4: $(HARNESS)
	$(HARNESS) $(call harness_args,plane4) --seed $(SEED)

test-plane8: $(HARNESS)
	$(HARNESS) $(call harness_args,plane8) --seed $(SEED)

test-plane-reset: $(HARNESS)
	$(HARNESS) $(call harness_args,plane-reset) --seed $(SEED)

test-latency: $(HARNESS)
	$(HARNESS) $(call harness_args,latency) --seed $(SEED)

test-dr1: $(HARNESS)
	$(HARNESS) $(call harness_args,dr1) --seed $(SEED)

test-dr2: $(HARNESS)
	$(HARNESS) $(call harness_args,dr2) --seed $(SEED)

test-dr3: $(HARNESS)
	$(HARNESS) $(call harness_args,dr3) --seed $(SEED)

test-dr4: $(HARNESS)
	$(HARNESS) $(call harness_args,dr4) --seed $(SEED)

test-dr5: $(HARNESS)
	$(HARNESS) $(call harness_args,dr5) --seed $(SEED)

test-dr11: $(HARNESS)
	$(HARNESS) $(call harness_args,dr11) --seed $(SEED)

test-dr11-8: $(HARNESS)
	$(HARNESS) $(call harness_args,dr11-8) --seed $(SEED)

test-top-regs: $(HARNESS)
	$(HARNESS) $(call harness_args,top-regs) --seed $(SEED)

test-r1: $(HARNESS)
	$(HARNESS) $(call harness_args,r1) --seed $(SEED)

test-r2-upgrade: $(HARNESS)
	$(HARNESS) $(call harness_args,r2-upgrade) --seed $(SEED)

test-r3: $(HARNESS)
	$(HARNESS) $(call harness_args,r3) --seed $(SEED)

# The socket models and checkers against the stand-in bridge of dv/ref, with
# no RTL in the loop: this checks the testbench, not the design
test-harness-standin: $(HARNESS)
	$(HARNESS) $(call harness_args,standin) --seed $(SEED)

test-model-fix-a: $(HARNESS)
	$(HARNESS) $(call harness_args,model-fix-a) --seed $(SEED)

test-model-fix-b: $(HARNESS)
	$(HARNESS) $(call harness_args,model-fix-b) --seed $(SEED)

test-model-pipeline: $(HARNESS)
	$(HARNESS) $(call harness_args,model-pipeline) --seed $(SEED)
