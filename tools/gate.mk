# =============================================================================
# gate.mk
# Netlist simulation in Poppy
# =============================================================================

REQUIRED_TOOLS += poppy

# A synthesized netlist with the ASAP7 cell models and the macro models.
# Timing checks are off, so the runs show function and unknown values only.
# GATE_TEST names a test of the Makefile, top-level or unit, and
# GATE_NETLIST the netlists of the modules that the test drives.
GATE_TEST    ?= top_reconfig
GATE_NETLIST ?= build/synth/top/netlist.v
GATE_DIR     := build/gate
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate_top      = $(word 1,$(TEST.$1))
gate_list     = $(word 2,$(TEST.$1))
gate_plusargs = $(filter +%,$(TEST.$1))

.PHONY: gate-sim gate-reset

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

# The test's list, nested lists opened, keeps the testbench, the packages and
# the macro models. The RTL that the netlist replaces goes, with the checkers
# and cover points that bind into it and the Verilator waivers.
gate_expand = expand() { grep -vE '^[[:space:]]*(//|$$)' "$$1" | while read -r word path; do \
  if [[ $$word == -f ]]; then expand "$$path"; else echo "$$word"; fi; done; }

$(GATE_DIR)/netlist.f: FORCE
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set"; exit 1; }
	@test -n "$(TEST.$(GATE_TEST))" || { echo "ERROR: no test named $(GATE_TEST)"; exit 1; }
	@for netlist in $(GATE_NETLIST); do \
	  test -s $$netlist || { echo "ERROR: no netlist at $$netlist, run make synth first"; exit 1; }; \
	done
	@mkdir -p $(GATE_DIR)
	@{ echo "+define+CCD_NETLIST"; \
	  echo "-f rtl/ccd_macros_sim.f"; \
	  printf '%s\n' $(GATE_NETLIST); \
	  printf '%s\n' $(GATE_CELLS); } > $@
	@$(gate_expand); expand $(call gate_list,$(GATE_TEST)) | \
	  awk '/\.vlt$$|^dv\/coverage\// { next } !/^rtl\// || /^rtl\/.*_pkg\.sv$$/' \
	  > $(GATE_DIR)/testbench.f
	@grep -q . $(GATE_DIR)/testbench.f || { echo "ERROR: the testbench list of $(GATE_TEST) is empty"; exit 1; }

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------

gate-sim: $(GATE_DIR)/netlist.f
	@echo "gate-sim $(GATE_TEST): $(GATE_NETLIST)"
	@cd $(GATE_DIR) && rm -f sim.log result
	@poppy sim -f $(GATE_DIR)/netlist.f -f $(GATE_DIR)/testbench.f --top $(call gate_top,$(GATE_TEST)) \
	  -nospecify --timescale 1ns/1ps --seed 1 $(call gate_plusargs,$(GATE_TEST)) \
	  > $(GATE_DIR)/sim.log 2>&1; \
	status=$$?; \
	if ((status != 0)); then verdict="FAIL exit code $$status"; \
	elif grep -qE 'ERROR|%Error|%Fatal|[Aa]ssertion failed' $(GATE_DIR)/sim.log; then verdict="FAIL error in the log"; \
	elif ! grep -q 'TEST PASSED' $(GATE_DIR)/sim.log; then verdict="FAIL no pass line"; \
	else verdict=PASS; fi; \
	echo "$$verdict $(GATE_TEST)" > $(GATE_DIR)/result; \
	echo "gate-sim $(GATE_TEST): $$verdict (see $(GATE_DIR)/sim.log)"; \
	[[ $$verdict == PASS ]]

# -----------------------------------------------------------------------------
# Reset from unknown state
# -----------------------------------------------------------------------------

# Every register and macro word starts unknown, and no initial value is set.
gate-reset: GATE_TEST := top_reconfig
gate-reset: GATE_NETLIST := build/synth/top/netlist.v
gate-reset: $(GATE_DIR)/netlist.f
	@echo "gate-reset: $(GATE_NETLIST)"
	@poppy sim -f $(GATE_DIR)/netlist.f rtl/ccd_pkg.sv dv/gate/ccd_gate_reset_tb.sv --top ccd_gate_reset_tb \
	  -nospecify --timescale 1ns/1ps > $(GATE_DIR)/reset.log 2>&1; \
	status=$$?; \
	if ((status != 0)); then verdict="FAIL exit code $$status"; \
	elif grep -qE 'ERROR|%Error|%Fatal' $(GATE_DIR)/reset.log; then verdict="FAIL error in the log"; \
	elif ! grep -q 'TEST PASSED' $(GATE_DIR)/reset.log; then verdict="FAIL no pass line"; \
	else verdict=PASS; fi; \
	echo "$$verdict" > $(GATE_DIR)/reset_result; \
	grep -E 'unknown in|TEST PASSED' $(GATE_DIR)/reset.log; \
	echo "gate-reset: $$verdict (see $(GATE_DIR)/reset.log)"; \
	[[ $$verdict == PASS ]]
