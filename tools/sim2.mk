# =============================================================================
# sim2.mk
# Tests in the second simulator
# =============================================================================

# Top-level tests run in Poppy, four-state, with every bound checker of the
# testbench file list. Each test is judged as dv/run_test.sh judges a
# Verilator run: the exit code, any error or failed assertion in the log, and
# the TEST PASSED line.
SIM2_TESTS    := top_guaranteed
SIM2_THREADS  := 2
SIM2_TIME     := 1800
REQUIRED_TOOLS += poppy

# The Verilator configuration files of the list are left out
build/sim2/ccd_tb.f: dv/tb/ccd_tb.f FORCE
	@mkdir -p build/sim2
	@grep -v '\.vlt$$' dv/tb/ccd_tb.f > $@

.PHONY: test-sim2
test-sim2:
	@rm -rf $(SIM2_TESTS:%=build/sim2/%)
	@$(MAKE) --no-print-directory -k $(SIM2_TESTS:%=build/sim2/%/result); \
	passed=0; failed=0; \
	for test in $(SIM2_TESTS); do \
	  result=$$(cat build/sim2/$$test/result 2> /dev/null || echo "FAIL no result"); \
	  echo "$$test (second simulator): $$result"; \
	  case $$result in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 -a $$passed -gt 0

build/sim2/%/result: build/sim2/ccd_tb.f FORCE
	@test "$(word 2,$(TEST.$*))" = dv/tb/ccd_tb.f || \
	  { echo "ERROR: $* is not a top-level test"; exit 1; }
	@mkdir -p build/sim2/$*
	@timeout $(SIM2_TIME) poppy sim -f build/sim2/ccd_tb.f \
	  --top $(word 1,$(TEST.$*)) --seed 1 --threads $(SIM2_THREADS) \
	  --build-threads $(SIM2_THREADS) --stop-after-errors 20 \
	  $(filter +%,$(TEST.$*)) > build/sim2/$*/run.log 2>&1; \
	code=$$?; \
	if ((code != 0)); then \
	  verdict="FAIL exit code $$code (see build/sim2/$*/run.log)"; \
	elif grep -qE 'ERROR|%Error|%Fatal|[Aa]ssertion failed|error:' build/sim2/$*/run.log; then \
	  verdict="FAIL error in build/sim2/$*/run.log"; \
	elif ! grep -q 'TEST PASSED' build/sim2/$*/run.log; then \
	  verdict="FAIL no pass line in build/sim2/$*/run.log"; \
	else \
	  verdict=PASS; \
	fi; \
	echo "$$verdict" > build/sim2/$*/result
