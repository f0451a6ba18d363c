# Line, branch and cover-point coverage

COVERAGE_OUT ?= $(OUT)/coverage
COVERAGE_LISTS ?= dv/tests/tests.txt dv/tests/tests_unit.txt
COVERAGE_KEEP_FAILED ?= 0

.PHONY: coverage

# Build under Verilator, run both builds and the unit testbenches, merge and report
coverage:
	@COVERAGE_JOBS=$(VERILATOR_THREADS) COVERAGE_KEEP_FAILED=$(COVERAGE_KEEP_FAILED) \
	  dv/coverage/run_coverage.sh $(COVERAGE_OUT) $(COVERAGE_LISTS)
