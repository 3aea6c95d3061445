# Line and branch coverage of the RTL under Verilator, and the test plan's cover points.
# Included by the Makefile, which defines BUILD, JOBS, BUILDS and each build's file lists and
# parameters. make coverage runs every test of make test, but those that cov/tests.txt leaves
# out, against the target.

COV_OUT ?= $(BUILD)/coverage
COV_JOBS ?= $(JOBS)
COV_TIMEOUT ?= 1200
COV_TESTS ?= cov/tests.txt

COVERAGE = python3 cov/coverage.py --out $(COV_OUT) --jobs $(COV_JOBS) --timeout $(COV_TIMEOUT) \
  $(foreach build,$(TEST_BUILDS),--build $(build) '$($(build)_LIST) $($(build)_CHECKERS)' '$($(build)_PARAMS)')

.PHONY: coverage

coverage:
	$(COVERAGE) --tests $(COV_TESTS)
