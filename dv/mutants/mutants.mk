# ============================================================================
# mutants.mk : mutant runs against the unit tests
# ============================================================================

.PHONY: mutants

mutants:
	SIM_CMD="$(SIM_CMD)" python3 dv/mutants/run.py
