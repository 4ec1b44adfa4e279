# Build, lint and test of the bridge

SEED ?= 1
BUILD ?= build
JOBS ?= $(shell nproc)

# A test is one process of under 100 MB, so the tests take one core each;
# the cap of one job per free GB is for the model builds that share the run
MEM_GB := $(shell awk '/^MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo 2>/dev/null)
TEST_JOBS ?= $(shell j=$(JOBS); m=$(or $(MEM_GB),1); [ $$m -lt $$j ] && j=$$m; echo $$(( j > 0 ? j : 1 )))

VERILATOR ?= verilator
SLANG ?= slang
RTL_F := rtl/glc.f
LINT_TOPS ?= glc_top
LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
SIZES := full pnr
size_def = $(if $(filter pnr,$(1)),-DGLC_PNR_SIZE,)

# Every unit and top-level test adds itself to TESTS
TESTS :=

# Compile a verilated model under this make's job server: $(1) is the
# folder, $(2) the top module
vl_make = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(VL_RUNTIME_MK)
VL_RUNTIME_MK = $(if $(filter 1,$(COVERAGE)),-f $(CURDIR)/dv/vl_runtime.mk)

# The unit testbenches build at -O1, except the construction and initial
# code (the __Slow files), which runs once. It builds at -O0, where the
# coverage builds' registration code compiles several times faster.
UNIT_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
vl_make_unit = $(call vl_make,$(1),$(2)) $(UNIT_OPT)

# Benches whose test runs for a second or two build at -O0 throughout, and
# so do the mutant rows on them. With coverage and no compiler cache the
# home tracker smoke bench built in 148 s of CPU time against 191 s at -O1,
# and its test took 1.4 s against 0.5 s.
UNIT_OPT_QUICK := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
vl_make_quick = $(call vl_make,$(1),$(2)) $(UNIT_OPT_QUICK)

# Compiler cache for the verilated models, kept in the build folder. The
# mutant runner points every copy of the tree at the same cache, so a mutant
# recompiles only the files that its change touches.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

.PHONY: all ci lint test elab model mutants clean
all: lint test

# What CI runs. The shared builds take every core first, with coverage
# counters in every model, and the lint and the design lint run beside them.
# The tests then take a core each on those builds, so the test run is also
# the coverage run, and the report merges its data once the tests are done.
# The proofs run beside the tests at the same priority and the mutant rows at
# lower priority, so the rows mostly use cores that the tests leave idle.
# Every phase runs to its end and keeps its own log, result, wall time and
# CPU time. The mutant priority is only lowered by 5 because a row's test
# has a wall-clock limit, and the proofs keep full priority for the same
# reason.
CI_FORMAL_JOBS ?= $(shell j=$$(( $(JOBS) / 4 )); echo $$(( j > 0 ? j : 1 )))
CI_FORMAL_LIMIT ?= 2400
CI_PHASES := lint elab prebuild test coverage formal mutants

ci:
	@mkdir -p $(BUILD)/logs; rm -f $(BUILD)/logs/ci-*.result $(BUILD)/logs/ci-*.rc; start=$$(date +%s); \
	phase() { \
	  begin=$$(date +%s); \
	  cpu=$$( { $$2 $(MAKE) --no-print-directory ci-$$1 >$(BUILD)/logs/ci-$$1.log 2>&1; \
	    echo $$? >$(BUILD)/logs/ci-$$1.rc; times; } | sed -n '2s/m/ /gp' | awk '{ print int($$1 * 60 + $$2 + $$3 * 60 + $$4) }'); \
	  echo "$$(cat $(BUILD)/logs/ci-$$1.rc) $$(( $$(date +%s) - begin )) $$cpu" >$(BUILD)/logs/ci-$$1.result; \
	}; \
	phase lint "nice -n 5" & phase elab "nice -n 5" & \
	phase prebuild ""; \
	phase formal "" & phase mutants "nice -n 5" & \
	phase test ""; \
	phase coverage ""; \
	wait; \
	status=0; \
	for p in $(CI_PHASES); do \
	  echo "==== $$p"; cat $(BUILD)/logs/ci-$$p.log; \
	done; \
	echo "==== phases"; \
	for p in $(CI_PHASES); do \
	  read -r rc seconds cpu <$(BUILD)/logs/ci-$$p.result || { rc=1; seconds="?"; cpu="?"; }; \
	  if [ "$$rc" -eq 0 ]; then result=pass; else result=FAIL; status=1; fi; \
	  printf '%-10s %-5s %6s s wall %7s s cpu\n' $$p $$result "$$seconds" "$$cpu"; \
	done; \
	echo "ci: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The phases of CI. The test phase runs make test on the coverage builds.
.PHONY: ci-lint ci-elab ci-prebuild ci-test ci-coverage ci-formal ci-mutants
ci-lint: lint
ci-elab: elab

# The mutant rows build with counters too, so that they share the compiler
# cache with the shared builds
ci-mutants:
	@$(MAKE) --no-print-directory mutants MUTANT_COVERAGE=1

ci-prebuild:
	@$(MAKE) --no-print-directory prebuild BUILD=$(COVERAGE_BUILD) COVERAGE=1

ci-test:
	@$(MAKE) --no-print-directory coverage-tests

ci-coverage:
	@$(MAKE) --no-print-directory coverage-report

# A proof run that reaches the phase's limit is stopped and fails. Every
# process under it is stopped, because each proof runs in a process group
# of its own that a signal to the run's group would miss.
ci-formal:
	@mkdir -p $(BUILD)/logs; rm -f $(BUILD)/logs/ci-formal.inner; \
	{ $(MAKE) --no-print-directory formal FORMAL_JOBS=$(CI_FORMAL_JOBS); echo $$? >$(BUILD)/logs/ci-formal.inner; } & run=$$!; \
	waited=0; \
	while [ ! -e $(BUILD)/logs/ci-formal.inner ] && [ $$waited -lt $(CI_FORMAL_LIMIT) ]; do sleep 5; waited=$$((waited + 5)); done; \
	if [ ! -e $(BUILD)/logs/ci-formal.inner ]; then \
	  echo "formal: stopped at the phase limit of $(CI_FORMAL_LIMIT) s"; \
	  below=$$(ps -e -o pid= -o ppid= | awk -v root=$$run '{ up[$$1] = $$2 } \
	    END { for (p in up) { q = p; while (q in up && q != root) q = up[q]; if (q == root && p != root) print p } }'); \
	  kill $$below 2>/dev/null; wait $$run; exit 1; \
	fi; \
	wait $$run; exit $$(cat $(BUILD)/logs/ci-formal.inner)

# Shared builds of the tests, on every core
.PHONY: prebuild
prebuild:
	@$(if $(strip $(PREBUILD)),$(MAKE) --no-print-directory -k -j $(JOBS) $(PREBUILD),true)

-include $(sort $(wildcard dv/tb/*/tb.mk))
-include dv/harness/harness.mk
-include dv/model/model.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include tools/tools.mk

# Lint: each shipped build (RAMs on macros) at both sizes, Verilator then
# slang; a warning fails
LINT_MACROS := -DGLC_USE_MACROS -f rtl/common/macros/macros.f

lint:
	@set -e; for size in $(SIZES); do for top in $(LINT_TOPS); do \
	  def=$$( [ $$size = pnr ] && echo -DGLC_PNR_SIZE || true ); \
	  echo "lint $$top ($$size)"; \
	  $(VERILATOR) --lint-only -Wall -Irtl $$def --top-module $$top $(LINT_WAIVERS) -f $(RTL_F) $(LINT_MACROS); \
	  $(SLANG) -q --top $$top -Irtl $$def -f $(RTL_F) $(LINT_MACROS) -Werror; \
	done; done

# Test: every registered test, summarised by dv/run_tests.sh
# Builds that several tests share, made once before the tests run side by side
PREBUILD ?=

test:
	@SEED=$(SEED) JOBS=$(TEST_JOBS) BUILD_JOBS=$(JOBS) PREBUILD="$(PREBUILD)" MAKE="$(MAKE)" \
	  BUILD="$(BUILD)" sh dv/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)
