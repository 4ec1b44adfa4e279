# Plane harness: several bridge instances, socket models and PHYs in one process

HARNESS := $(BUILD)/glc_harness
HARNESS_OBJ := $(BUILD)/harness
HARNESS_SOURCES := $(sort $(wildcard dv/harness/*.cpp dv/ref/*.cpp))
HARNESS_HEADERS := $(wildcard dv/harness/*.h dv/ref/*.h)
HARNESS_RTL := $(shell find rtl -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.f' 2>/dev/null)
HARNESS_SVA := $(foreach f,$(sort $(wildcard rtl/sva/*.f)),-f $(f))

HARNESS_CFLAGS := -std=c++17

# The model and the harness build at -O2, which runs a plane faster for
# about a fifth more compile time than -O1. Code that runs once at
# construction stays at -O1. In the coverage builds the model's generated
# code builds at -Os, which ran the plane tests 7 to 15% faster than -O1 and
# 8% faster than -O2, for about two fifths more compile time than -O1. The
# harness's own sources stay at -O1 there. The construction code, which
# registers every coverage point, builds at -O0, where it compiles several
# times faster and still runs only once.
HARNESS_OPT := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
ifeq ($(COVERAGE),1)
HARNESS_OPT := OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-O1 USER_OPT=-O1
endif

# The harness steps its instances on several host threads. make test runs a
# test per core, so every test that make starts takes HARNESS_THREADS threads,
# one unless given. The customer's lines take the harness's own default, as
# they do when typed, and so do the long push figure runs unless
# HARNESS_THREADS is given.
HARNESS_THREADS ?= 1
export GLC_HARNESS_THREADS := $(HARNESS_THREADS)
LONG_THREADS := $(if $(filter command line environment,$(origin HARNESS_THREADS)),$(HARNESS_THREADS),0)

.PHONY: harness
PREBUILD := harness $(PREBUILD)
harness: $(HARNESS)

$(HARNESS): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_RTL) dv/harness/harness.mk dv/harness/public.vlt
	@mkdir -p $(HARNESS_OBJ)
	$(VERILATOR) --cc --exe --top-module glc_top -Irtl +incdir+rtl dv/harness/public.vlt \
	  -f $(RTL_F) $(HARNESS_SVA) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(HARNESS_OBJ) -o glc_harness \
	  -CFLAGS "$(HARNESS_CFLAGS)" -LDFLAGS -lz \
	  $(abspath $(HARNESS_SOURCES))
	$(call vl_make,$(HARNESS_OBJ),glc_top) $(HARNESS_OPT)
	cp $(HARNESS_OBJ)/glc_harness $@.new
	mv -f $@.new $@

# Probe build: the same harness with the signals of dv/harness/probe.vlt
# public, for --probe on DR11. It stays outside make test.
PROBE_HARNESS := $(BUILD)/glc_harness_probe
PROBE_OBJ := $(BUILD)/harness_probe

.PHONY: probe-harness probe-dr11 probe-dr11-8
probe-harness: $(PROBE_HARNESS)

$(PROBE_HARNESS): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_RTL) dv/harness/harness.mk dv/harness/public.vlt \
  dv/harness/probe.vlt
	@mkdir -p $(PROBE_OBJ)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --top-module glc_top -Irtl +incdir+rtl dv/harness/public.vlt \
	  dv/harness/probe.vlt -f $(RTL_F) $(HARNESS_SVA) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(PROBE_OBJ) -o glc_harness_probe \
	  -CFLAGS "$(HARNESS_CFLAGS)" -LDFLAGS -lz \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  $(abspath $(HARNESS_SOURCES))
	cp $(PROBE_OBJ)/glc_harness_probe $@.new
	mv -f $@.new $@

probe-dr11: $(PROBE_HARNESS)
	$(PROBE_HARNESS) $(call harness_args,dr11) --seed $(SEED) --probe

probe-dr11-8: $(PROBE_HARNESS)
	$(PROBE_HARNESS) $(call harness_args,dr11-8) --seed $(SEED) --probe

# Each test runs the harness once with the arguments kept in dv/tests/cases
harness_args = $(shell cat dv/tests/cases/harness-$(1).args)

TESTS += test-plane2 test-plane4 test-plane8 test-plane-reset test-latency
TESTS += test-dr1 test-dr2 test-dr3 test-dr4 test-dr5 test-dr11 test-dr11-8 test-top-regs
TESTS += test-harness-standin
TESTS += test-idle-power-short test-idle-read-first
TESTS += test-r1 test-r2-upgrade test-r3 test-model-fix-a test-model-fix-b test-model-pipeline

.PHONY: test-plane2 test-plane4 test-plane8 test-plane-reset test-latency
.PHONY: test-dr1 test-dr2 test-dr3 test-dr4 test-dr5 test-dr11 test-dr11-8 test-top-regs
.PHONY: test-harness-standin test-idle-power-short test-idle-read-first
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

# The idle run with pushes armed after the burst whose consumers read every
# line before its deadline, which falls in the measured window
test-idle-read-first: $(HARNESS)
	$(HARNESS) $(call harness_args,idle-read-first) --seed $(SEED)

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
PUSH_TESTS := test-push-read-race test-push-late test-push-reown test-push-backinv test-push-full test-dr8 test-dr12 \
  test-dr13 test-r2-push test-r4 test-push-halo-short test-push-share-short \
  test-push-halo-shift-short test-push-halo-skip-short test-push-migratory-short test-push-overflow-short
TESTS += $(PUSH_TESTS)
.PHONY: $(PUSH_TESTS)
$(PUSH_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

# The customer's push figures, each a push run against the same run with
# --no-push on the customer's seed, and the long wrong-guess runs against
# their derived bounds. They take minutes, so they stay out of make test.
# The overflow run checks lost arm requests; its hit rate has no target.
PUSH_FIGURES := test-push-halo test-push-share test-push-share-failed test-push-halo-overflow \
  test-push-halo-shift test-push-halo-skip test-push-migratory
.PHONY: $(PUSH_FIGURES)
$(PUSH_FIGURES) test-push-halo-quiet: GLC_HARNESS_THREADS := $(LONG_THREADS)
$(PUSH_FIGURES): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*)

# The customer's runs, shortened on the customer's seeds
TESTS += test-halo test-halo-no-push test-fail-link4
.PHONY: test-halo test-halo-no-push test-fail-link4

test-halo: $(HARNESS)
	$(HARNESS) $(call harness_args,halo)

test-halo-no-push: $(HARNESS)
	$(HARNESS) $(call harness_args,halo-no-push)

test-fail-link4: $(HARNESS)
	$(HARNESS) $(call harness_args,fail-link4)

# The customer's runs exactly as written, outside make test
.PHONY: run-customer run-halo run-halo-no-push run-fail-link run-idle-power
run-customer: run-halo run-halo-no-push run-fail-link run-idle-power
run-halo run-halo-no-push run-fail-link run-idle-power: GLC_HARNESS_THREADS := 0

run-halo: $(HARNESS)
	$(HARNESS) --sockets 8 --workload halo --steps 200 --phy-lat 24 --seed 7

run-halo-no-push: $(HARNESS)
	$(HARNESS) --sockets 8 --workload halo --no-push --seed 7

run-fail-link: $(HARNESS)
	$(HARNESS) --sockets 4 --workload random-share --fail-link 2:0 --ber 1e-6 --seed 3

run-idle-power: $(HARNESS)
	$(HARNESS) --sockets 8 --workload idle-after-burst --report power

# A failed link in each dimension of the cube, under random sharing and
# under all-to-all reads that fill the detour's buffers. Both runs go even
# when the first fails.
TESTS += test-fail-link8-d0 test-fail-link8-d1 test-fail-link8-d2
.PHONY: test-fail-link8-d0 test-fail-link8-d1 test-fail-link8-d2

test-fail-link8-d0: $(HARNESS)
	$(HARNESS) $(call harness_args,fail8-d0-share) --seed $(SEED); share=$$?; \
	  $(HARNESS) $(call harness_args,fail8-d0-all) --seed $(SEED); all=$$?; \
	  test $$share -eq 0 && test $$all -eq 0

test-fail-link8-d1: $(HARNESS)
	$(HARNESS) $(call harness_args,fail8-d1-share) --seed $(SEED); share=$$?; \
	  $(HARNESS) $(call harness_args,fail8-d1-all) --seed $(SEED); all=$$?; \
	  test $$share -eq 0 && test $$all -eq 0

test-fail-link8-d2: $(HARNESS)
	$(HARNESS) $(call harness_args,fail8-d2-share) --seed $(SEED); share=$$?; \
	  $(HARNESS) $(call harness_args,fail8-d2-all) --seed $(SEED); all=$$?; \
	  test $$share -eq 0 && test $$all -eq 0

# A link cut in traffic is fatal: the run must stop with the link down in
# the error log at both ends, the interrupt raised and the stuck
# transactions listed, so the harness fails and the target checks why
TESTS += test-link-cut
.PHONY: test-link-cut
test-link-cut: $(HARNESS)
	@mkdir -p $(BUILD)/logs
	@$(HARNESS) $(call harness_args,link-cut) --seed $(SEED) >$(BUILD)/logs/link-cut.out 2>&1; \
	  rc=$$?; cat $(BUILD)/logs/link-cut.out; \
	  if [ $$rc -ne 1 ]; then echo "test-link-cut: harness exit code $$rc, expected 1"; exit 1; fi; \
	  grep -q '^link-cut: the plane stopped as specified' $(BUILD)/logs/link-cut.out && \
	  grep -q '^Stuck transactions' $(BUILD)/logs/link-cut.out

# Whole-plane reset in traffic, then every port in the first cycle after it
TESTS += test-reset-ports
.PHONY: test-reset-ports
test-reset-ports: $(HARNESS)
	$(HARNESS) $(call harness_args,reset-ports) --seed $(SEED)

# The socket port against a held snoop answer, a snoop line and a WriteBack
# on one lane, a WriteBack on the tag of a push-served read, an Upgrade sent
# while a SnpInv of its line waits for the socket, alone, behind SnpInvs of
# other lines or on the busy tag of a push-served read, resets of one to
# eight cycles checked from the cycle in which rst_n falls, and HT_RSV and
# HT_SHARED rewritten with home tracker entries in use
PORT_TESTS := test-port-deadlock test-push-tag-wb test-upgrade-snoop-race test-upgrade-snoop-queue \
  test-upgrade-snoop-tag test-reset-first test-ht-split
TESTS += $(PORT_TESTS)
.PHONY: $(PORT_TESTS)
$(PORT_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

# Bit errors at 1e-6 with forced errors on the second flit of data packets;
# the long run stays outside make test
TESTS += test-ber-short
.PHONY: test-ber-short run-ber-long
test-ber-short: $(HARNESS)
	$(HARNESS) $(call harness_args,ber-short) --seed $(SEED)

run-ber-long: $(HARNESS)
	$(HARNESS) $(call harness_args,ber-long) --seed $(SEED)

# The test_mode input: the idle run, with pushes armed across its idle
# window, once with it low and once with it high. Every clock gate must be
# open in the second run, and the ports must show the same values in every
# cycle.
TESTS += test-test-mode
.PHONY: test-test-mode
test-test-mode: $(HARNESS)
	$(HARNESS) $(call harness_args,test-mode) --seed $(SEED)

# Pushes armed across the idle window on eight sockets: once read by their
# consumer first, so that the home cancels them inside the duty window, and
# once left to leave at their deadlines, compared with test_mode high. The
# second takes minutes, so it stays out of make test.
IDLE_PUSH_TESTS := test-idle-armed-read test-test-mode-push
TESTS += test-idle-armed-read
.PHONY: $(IDLE_PUSH_TESTS)
$(IDLE_PUSH_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

# The idle run with pushes still armed when its duty window starts, so that
# the push engine's enable counts while the lines wait. The pushes then
# leave at their deadlines, and the standby limit and a second duty window
# count from their last flit. make test runs it on four sockets after a
# short burst, and the full run on eight stays out of make test.
TESTS += test-idle-armed-power-short
.PHONY: test-idle-armed-power-short run-idle-power-armed
run-idle-power-armed: GLC_HARNESS_THREADS := 0

test-idle-armed-power-short: $(HARNESS)
	$(HARNESS) $(call harness_args,idle-armed-power-short) --seed $(SEED)

run-idle-power-armed: $(HARNESS)
	$(HARNESS) --sockets 8 --workload idle-after-armed --report power

# Clock gates at the top: light load, requests in the first cycle after the
# gates close, resets while gated and while waking, and heavy traffic with
# every gate toggling on three seeds
POWER_TESTS := test-power-light test-power-light-fanin test-power-light-2hop test-wake-burst test-gated-reset
TESTS += $(POWER_TESTS) test-power-toggle
.PHONY: $(POWER_TESTS) test-power-toggle
$(POWER_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

test-power-toggle: $(HARNESS)
	@rc=0; for seed in $(SEED) $$(( $(SEED) + 1 )) $$(( $(SEED) + 2 )); do \
	  $(HARNESS) $(call harness_args,power-toggle) --seed $$seed || rc=1; \
	done; exit $$rc

# The quiet halo, in which the producers compute for several PM_IDLE periods
# between their halo writes and the barrier, and the cases of the functional
# cover bins: ErrRsp after a wrong route-table entry, SNP_S at the socket
# port, bit errors on standby and wake commands, and a retrain in traffic.
# The quiesce of the failed-link procedure right after reset goes with them.
CASE_TESTS := test-push-halo-quiet-short test-err-rsp test-quiesce-init test-snoop-shared test-command-crc \
  test-retrain
TESTS += $(CASE_TESTS)
.PHONY: $(CASE_TESTS) test-push-halo-quiet
$(CASE_TESTS): test-%: $(HARNESS)
	$(HARNESS) $(call harness_args,$*) --seed $(SEED)

# The push targets on the quiet halo, against --no-push, outside make test
test-push-halo-quiet: $(HARNESS)
	$(HARNESS) $(call harness_args,push-halo-quiet)

# A home's SnpInv of an unread pushed line against the consumer's own RdOwn
# of it, the snoop reaching the requester tracker before, in and after the
# cycle in which it allocates the RdOwn
TESTS += test-push-snoop-race
.PHONY: test-push-snoop-race
test-push-snoop-race: $(HARNESS)
	$(HARNESS) $(call harness_args,push-snoop-race) --seed $(SEED)

# A PHY that stays awake when its link asks it to sleep, for a wake of the
# link's own and for the partner's wake; a retrain crossed by a REPLAY, with
# the errors lasting until one end and until both ends train; tracker
# timeouts within their window; an unknown request opcode at the home; and
# test_mode against bursts with idle gaps and tracker timeouts. The two
# runs of a pair both go even when the first fails.
FAULT_TESTS := test-phy-stay-awake test-retrain-replay test-ht-timeout test-unknown-opcode test-test-mode-bursts
TESTS += $(FAULT_TESTS)
.PHONY: $(FAULT_TESTS)

test-phy-stay-awake: $(HARNESS)
	$(HARNESS) $(call harness_args,phy-awake-own) --seed $(SEED); own=$$?; \
	  $(HARNESS) $(call harness_args,phy-awake-partner) --seed $(SEED); partner=$$?; \
	  test $$own -eq 0 && test $$partner -eq 0

test-retrain-replay: $(HARNESS)
	$(HARNESS) $(call harness_args,retrain-replay-a) --seed $(SEED); one=$$?; \
	  $(HARNESS) $(call harness_args,retrain-replay-b) --seed $(SEED); both=$$?; \
	  test $$one -eq 0 && test $$both -eq 0

test-ht-timeout: $(HARNESS)
	$(HARNESS) $(call harness_args,ht-timeout) --seed $(SEED)

test-unknown-opcode: $(HARNESS)
	$(HARNESS) $(call harness_args,unknown-op-3) --seed $(SEED); three=$$?; \
	  $(HARNESS) $(call harness_args,unknown-op-7) --seed $(SEED); seven=$$?; \
	  test $$three -eq 0 && test $$seven -eq 0

test-test-mode-bursts: $(HARNESS)
	$(HARNESS) $(call harness_args,test-mode-bursts) --seed $(SEED)
