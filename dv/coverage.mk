# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

COVERAGE_JOBS    ?= 8
COVERAGE_TIMEOUT ?= 2400

.PHONY: coverage

# The runner's result is ignored here because coverage.py fails the target
# on any run that left no data, and counts passing runs only.
coverage:
	-python3 dv/run_tests.py --coverage --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TIMEOUT)
	python3 dv/coverage.py
