# =============================================================================
# coverage.mk
# Line, branch and cover-point coverage of the test suite
# =============================================================================

.PHONY: coverage
coverage:
	@echo "ERROR: coverage is not set up"; exit 1
