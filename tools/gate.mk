# =============================================================================
# gate.mk
# Netlist simulation in Poppy
# =============================================================================

REQUIRED_TOOLS += poppy

# A synthesized netlist with the ASAP7 cell models and the macro models.
# Timing checks are off, so the runs show function and unknown values only.
# GATE_TEST names a test of the Makefile, top-level or unit, and
# GATE_NETLIST the netlists of the modules that the test drives.
#
# Poppy runs the block netlist at about 120 cycles a second on one thread,
# so the default is the shortest top-level test that configures one port,
# at the fewest frames it accepts (about 250,000 cycles). GATE_FRAMES
# replaces the frame count of the test's line, and GATE_TIME stops the run
# on the wall clock, which fails it.
GATE_TEST    ?= top_merge_frame_end
GATE_FRAMES  ?= 6
GATE_NETLIST ?= build/synth/top/netlist.v
GATE_THREADS ?= 1
GATE_TIME    ?= 7200
GATE_DIR     := build/gate
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate_top      = $(word 1,$(TEST.$1))
gate_list     = $(word 2,$(TEST.$1))
gate_plusargs = $(if $(GATE_FRAMES),$(filter-out +frames=%,$(filter +%,$(TEST.$1))) +frames=$(GATE_FRAMES),$(filter +%,$(TEST.$1)))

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

# A progress line every 16,384 cycles carries the wall clock, so the rate can
# be read from the log while the run goes on.
gate-sim: $(GATE_DIR)/netlist.f
	@echo "gate-sim $(GATE_TEST): $(GATE_NETLIST), $(call gate_plusargs,$(GATE_TEST))"
	@cd $(GATE_DIR) && rm -f sim.log result
	@start=$$(date +%s); \
	timeout $(GATE_TIME) poppy sim -f $(GATE_DIR)/netlist.f -f $(GATE_DIR)/testbench.f \
	  dv/gate/ccd_gate_progress.sv --top $(call gate_top,$(GATE_TEST)) --top ccd_gate_progress \
	  -nospecify --timescale 1ns/1ps --seed 1 --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
	  $(call gate_plusargs,$(GATE_TEST)) > $(GATE_DIR)/sim.log 2>&1; \
	status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	if ((status == 124)); then verdict="FAIL stopped after $(GATE_TIME) s of wall time"; \
	elif ((status != 0)); then verdict="FAIL exit code $$status"; \
	elif grep -qE 'ERROR|%Error|%Fatal|[Aa]ssertion failed' $(GATE_DIR)/sim.log; then verdict="FAIL error in the log"; \
	elif ! grep -q 'TEST PASSED' $(GATE_DIR)/sim.log; then verdict="FAIL no pass line"; \
	else verdict=PASS; fi; \
	cycles=$$(sed -n 's/^progress: cycle \([0-9]*\),.*/\1/p' $(GATE_DIR)/sim.log | tail -n 1); \
	echo "$$verdict $(GATE_TEST) $(call gate_plusargs,$(GATE_TEST)), $$wall s of wall time, $${cycles:-no} cycles by the last progress line" \
	  > $(GATE_DIR)/result; \
	echo "gate-sim: $$(cat $(GATE_DIR)/result) (see $(GATE_DIR)/sim.log)"; \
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
