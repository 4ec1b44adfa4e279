# Build, lint and test of the bridge

SEED ?= 1
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))

VERILATOR ?= verilator
SLANG ?= slang
RTL_F := rtl/glc.f
LINT_TOPS ?= glc_top
LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
SIZES := full pnr
size_def = $(if $(filter pnr,$(1)),-DGLC_PNR_SIZE,)

# Every unit and top-level test adds itself to TESTS
TESTS :=

.PHONY: all ci lint test elab model mutants clean
all: lint test

# What CI runs
ci: lint test elab mutants

-include $(sort $(wildcard dv/tb/*/tb.mk))
-include dv/harness/harness.mk
-include dv/model/model.mk
-include dv/mutants/mutants.mk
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
	@SEED=$(SEED) JOBS=$(TEST_JOBS) PREBUILD="$(PREBUILD)" MAKE="$(MAKE)" BUILD="$(BUILD)" \
	  sh dv/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)
