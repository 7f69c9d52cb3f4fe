# =============================================================================
# pnr.mk
# Layout of the units with laypnr in the OpenROAD flow
# =============================================================================

REQUIRED_TOOLS += laypnr

# Every module that ccd_top instantiates, in order of cell count, smallest
# first. The block is far past the size that the flow takes in one piece, so
# every unit is laid out on its own from syn/config.mk and syn/ccd_top.sdc.
PNR_UNITS ?= reset_sync cfg_read_share frame_seq host_regs map_writer report_ingest \
  sla_engine host_stats packer calendar tenant_sched tcont_sched placer host_cfg_bank

PNR_CORES ?= 2

pnr_module = $(call build_top,$1)
pnr_dir    = build/pnr/$1
pnr_flow   = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(call pnr_dir,$1) \
  UNIT=$(call pnr_module,$1) NETLIST=$(CURDIR)/build/synth/$1/netlist.v \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v laypnr)

.PHONY: pnr

# -----------------------------------------------------------------------------
# All units
# -----------------------------------------------------------------------------

# Every unit runs even after another fails, and the summary decides. A unit
# passes when its layout and the equivalence of its routed netlist pass.
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr.$$unit; done; \
	status=0; \
	for unit in $(PNR_UNITS); do \
	  layout=$$(cat $(call pnr_dir,$$unit)/result 2> /dev/null || echo "FAIL no result"); \
	  equiv=$$(cut -c1-4 build/equiv/$$unit/result 2> /dev/null || echo "FAIL"); \
	  echo "$$unit: layout $$layout; equivalence $$equiv"; \
	  [[ $$layout == PASS* && $$equiv == PASS ]] || status=1; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------

# The netlist is laid out even where synthesis misses the clock, so that the
# routed figure can be read. The verdict of synthesis is kept beside it.
$(addprefix pnr.,$(BUILDS)): pnr.%: FORCE
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set"; exit 1; }
	@command -v laypnr > /dev/null || { echo "ERROR: laypnr is not on PATH"; exit 1; }
	@test -n "$(BUILD.$*)" || { echo "ERROR: no build named $*"; exit 1; }
	@rm -rf $(call pnr_dir,$*) build/equiv/$*
	@mkdir -p $(call pnr_dir,$*)
	@$(MAKE) --no-print-directory synth SYNTH_BUILD=$* > $(call pnr_dir,$*)/synth.log 2>&1; \
	  cp build/synth/$*/result $(call pnr_dir,$*)/synth_result 2> /dev/null; \
	  test -s build/synth/$*/netlist.v || \
	    { echo "FAIL synthesis wrote no netlist" > $(call pnr_dir,$*)/result; exit 0; }; \
	  echo "layout $*: $(call pnr_module,$*) in $(call pnr_dir,$*)"; \
	  $(call pnr_flow,$*) > $(call pnr_dir,$*)/flow.log 2>&1 || \
	    { echo "FAIL the flow stopped, see $(call pnr_dir,$*)/flow.log" > $(call pnr_dir,$*)/result; exit 0; }; \
	  syn/read_reports.py $(call pnr_module,$*) $(call pnr_dir,$*) | tee $(call pnr_dir,$*)/figures.txt; \
	  $(MAKE) --no-print-directory equiv.$*

# -----------------------------------------------------------------------------
# Equivalence of a routed unit
# -----------------------------------------------------------------------------

pnr_netlist = $(call pnr_dir,$1)/results/asap7/$(call pnr_module,$1)/base/6_final.v

$(addprefix equiv.,$(BUILDS)): equiv.%: FORCE
	@tools/equiv.sh build/equiv/$* $(call pnr_netlist,$*) build/synth/$*/stages \
	  $(call build_top,$*) $(call build_list,$*) $(call build_options,$*)
