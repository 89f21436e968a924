# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

COVERAGE_JOBS    ?= $(shell nproc)
COVERAGE_TIMEOUT ?= 2400

.PHONY: coverage coverage-report

# The runner's result is ignored here because coverage.py fails the target
# on any run that left no data, and counts passing runs only.
coverage:
	-python3 dv/run_tests.py --coverage --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TIMEOUT)
	python3 dv/coverage.py

# The Verilator runs of the last make test, which carry coverage. The runner
# records them only for a run of the whole list, so a partial run leaves no
# run list and fails here.
coverage-report:
	python3 dv/coverage.py --data build/tests --out build/cov
