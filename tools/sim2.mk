# =============================================================================
# sim2.mk
# Tests in the second simulator
# =============================================================================

.PHONY: test-sim2
test-sim2:
	@echo "ERROR: the second simulator is not set up"; exit 1
