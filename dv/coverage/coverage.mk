# Line and branch coverage of the RTL over the tests of make test, with the
# harness's functional cover points. The tests run as make test runs them,
# from their own builds in the coverage folder. CI runs its tests this way
# and the report after them, so there is no second test run.

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_MERGED := $(COVERAGE_BUILD)/merged.dat

# The coverage points are registered by one generated function per model,
# which had not compiled after half an hour at -O1 for the home tracker's
# testbench, so the coverage builds split it into pieces of 500 statements
ifeq ($(COVERAGE),1)
override VERILATOR += --coverage-line --output-split-cfuncs 500
endif

.PHONY: coverage coverage-tests coverage-report

# The report runs after failed tests too, but either failure fails the target
coverage:
	@$(MAKE) --no-print-directory coverage-tests; tests=$$?; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]

coverage-tests:
	@rm -rf $(COVERAGE_DATA); mkdir -p $(COVERAGE_DATA)
	@GLC_COVERAGE_DIR=$(abspath $(COVERAGE_DATA)) $(MAKE) --no-print-directory test \
	  BUILD=$(COVERAGE_BUILD) COVERAGE=1 SEED=$(SEED) JOBS=$(JOBS)

coverage-report:
	@ls $(COVERAGE_DATA)/line-*.dat >/dev/null 2>&1 || { echo "coverage: no line data in $(COVERAGE_DATA)"; exit 1; }
	verilator_coverage --write $(COVERAGE_MERGED) $(COVERAGE_DATA)/line-*.dat
	@rm -rf $(COVERAGE_BUILD)/annotated
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 $(COVERAGE_MERGED) >/dev/null
	python3 dv/coverage/report.py --merged $(COVERAGE_MERGED) --waivers dv/coverage/waivers.tsv \
	  --functional $(COVERAGE_DATA) --missed $(COVERAGE_BUILD)/missed.txt
