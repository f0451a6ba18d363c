# Line, branch and cover-point coverage

COVERAGE_OUT ?= $(OUT)/coverage
COVERAGE_LISTS ?= dv/tests/tests.txt dv/tests/tests_unit.txt
COVERAGE_KEEP_FAILED ?= 0
COVERAGE_REUSE ?= $(OUT)/verilator

.PHONY: coverage

# Build under Verilator, run both builds and the unit testbenches, merge and report
# Runs that make test-verilator made on the same testbench build are taken from COVERAGE_REUSE
# instead of being made again. Set it empty to run every test here.
coverage:
	@COVERAGE_KEEP_FAILED=$(COVERAGE_KEEP_FAILED) COVERAGE_REUSE=$(COVERAGE_REUSE) \
	  dv/coverage/run_coverage.sh $(COVERAGE_OUT) $(COVERAGE_LISTS)
