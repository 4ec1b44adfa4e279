# Plane harness: several bridge instances, socket models and PHYs in one process

HARNESS := $(BUILD)/glc_harness
HARNESS_OBJ := $(BUILD)/harness
HARNESS_SOURCES := $(sort $(wildcard dv/harness/*.cpp dv/ref/*.cpp))
HARNESS_HEADERS := $(wildcard dv/harness/*.h dv/ref/*.h)
HARNESS_RTL := $(shell find rtl -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' 2>/dev/null)
HARNESS_SVA := $(foreach f,$(sort $(wildcard rtl/sva/*.f)),-f $(f))

HARNESS_CFLAGS := -O1 -std=c++17

.PHONY: harness
PREBUILD += harness
harness: $(HARNESS)

$(HARNESS): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_RTL) dv/harness/harness.mk dv/harness/public.vlt
	@mkdir -p $(HARNESS_OBJ)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module glc_top -Irtl +incdir+rtl dv/harness/public.vlt \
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
TESTS += test-idle-power-short
TESTS += test-r1 test-r2-upgrade test-r3 test-model-fix-a test-model-fix-b test-model-pipeline

.PHONY: test-plane2 test-plane4 test-plane8 test-plane-reset test-latency
.PHONY: test-dr1 test-dr2 test-dr3 test-dr4 test-dr5 test-dr11 test-dr11-8 test-top-regs
.PHONY: test-harness-standin test-idle-power test-idle-power-short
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

# The idle target: standby and clock-enable duty after a burst, then wake
# and reset in standby. The full run takes minutes, so make test runs it
# after a short burst.
test-idle-power: $(HARNESS)
	$(HARNESS) $(call harness_args,idle-power) --seed $(SEED)

test-idle-power-short: $(HARNESS)
	$(HARNESS) $(call harness_args,idle-power-short) --seed $(SEED)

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

# Push: directed cases and short random runs on the test seed
PUSH_TESTS := test-push-read-race test-push-reown test-push-backinv test-push-full test-dr8 test-dr12 \
  test-dr13 test-r2-push test-r4 test-push-halo-short test-push-share-short
TESTS += $(PUSH_TESTS)
.PHONY: $(PUSH_TESTS)
$(PUSH_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

# The customer's push figures, each a push run against the same run with
# --no-push on the customer's seed. They take minutes, so they stay out of
# make test. The overflow run is information and has no target.
PUSH_FIGURES := test-push-halo test-push-share test-push-share-failed test-push-halo-overflow
.PHONY: $(PUSH_FIGURES)
$(PUSH_FIGURES): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*)
