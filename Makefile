# =============================================================================
# Makefile
# Lint, unit tests and elaboration of the block
# =============================================================================

SHELL := bash
JOBS  ?= $(shell nproc)

# -----------------------------------------------------------------------------
# Shipped builds
# BUILD.name := top file-list [-Gparameter=value ...]
# -----------------------------------------------------------------------------

BUILD.top            := ccd_top         rtl/ccd_top.f
BUILD.reset_sync     := ccd_reset_sync  rtl/ccd_common.f
BUILD.ram_sp         := ccd_ram_sp      rtl/ccd_common.f
BUILD.ram_sp_rows    := ccd_ram_sp      rtl/ccd_common.f -GDEPTH=600 -GWIDTH=40
BUILD.ram_sp_grid    := ccd_ram_sp      rtl/ccd_common.f -GDEPTH=300 -GWIDTH=300
BUILD.ram_1r1w       := ccd_ram_1r1w    rtl/ccd_common.f
BUILD.ram_1r1w_grid  := ccd_ram_1r1w    rtl/ccd_common.f -GDEPTH=300 -GWIDTH=100
BUILD.fifo           := ccd_fifo        rtl/ccd_common.f
BUILD.axis_slice     := ccd_axis_slice  rtl/ccd_common.f
BUILD.host_regs      := ccd_regs        rtl/ccd_host.f
BUILD.host_cfg_bank  := ccd_cfg_bank    rtl/ccd_host.f
BUILD.host_stats     := ccd_stats       rtl/ccd_host.f
BUILD.report_ingest  := ccd_report_ingest rtl/ccd_pass.f
BUILD.sla_engine     := ccd_sla_engine  rtl/ccd_pass.f
BUILD.calendar       := ccd_calendar    rtl/ccd_calendar.f
BUILD.tcont_sched    := ccd_tcont_sched rtl/ccd_sched.f
BUILD.tenant_sched   := ccd_tenant_sched rtl/ccd_sched.f
BUILD.frame_seq      := ccd_frame_seq   rtl/ccd_backend.f
BUILD.placer         := ccd_placer      rtl/ccd_backend.f
BUILD.packer         := ccd_packer      rtl/ccd_backend.f
BUILD.map_writer     := ccd_map_writer  rtl/ccd_backend.f

# -----------------------------------------------------------------------------
# Tests
# TEST.name := top file-list [-build-option ...] [+plusarg ...]
# -----------------------------------------------------------------------------

TEST.reset_sync      := ccd_reset_sync_tb  dv/unit/common/ccd_common_tb.f
TEST.ram_sp_flops    := ccd_ram_sp_tb      dv/unit/common/ccd_common_tb.f -GDEPTH=100 -GWIDTH=20
TEST.ram_sp_rows     := ccd_ram_sp_tb      dv/unit/common/ccd_common_tb.f -GDEPTH=600 -GWIDTH=40
TEST.ram_sp_grid     := ccd_ram_sp_tb      dv/unit/common/ccd_common_tb.f -GDEPTH=300 -GWIDTH=300
TEST.ram_sp_wide     := ccd_ram_sp_tb      dv/unit/common/ccd_common_tb.f -GDEPTH=512 -GWIDTH=512
TEST.ram_sp_deep     := ccd_ram_sp_tb      dv/unit/common/ccd_common_tb.f -GDEPTH=3000 -GWIDTH=39
TEST.ram_1r1w_flops  := ccd_ram_1r1w_tb    dv/unit/common/ccd_common_tb.f -GDEPTH=16 -GWIDTH=48
TEST.ram_1r1w_grid   := ccd_ram_1r1w_tb    dv/unit/common/ccd_common_tb.f -GDEPTH=200 -GWIDTH=70
TEST.ram_1r1w_column := ccd_ram_1r1w_tb    dv/unit/common/ccd_common_tb.f -GDEPTH=40 -GWIDTH=130
TEST.ram_1r1w_rows   := ccd_ram_1r1w_tb    dv/unit/common/ccd_common_tb.f -GDEPTH=300 -GWIDTH=40
TEST.fifo            := ccd_fifo_tb        dv/unit/common/ccd_common_tb.f -GDEPTH=5 -GWIDTH=16
TEST.fifo_single     := ccd_fifo_tb        dv/unit/common/ccd_common_tb.f -GDEPTH=1 -GWIDTH=8
TEST.fifo_even       := ccd_fifo_tb        dv/unit/common/ccd_common_tb.f -GDEPTH=8 -GWIDTH=33
TEST.axis_slice      := ccd_axis_slice_tb  dv/unit/common/ccd_common_tb.f
TEST.packer          := ccd_packer_tb      dv/unit/packer/ccd_packer_tb.f +seed=1
TEST.packer_seed7    := ccd_packer_tb      dv/unit/packer/ccd_packer_tb.f +seed=7
TEST.calendar        := ccd_calendar_tb    dv/unit/calendar/ccd_calendar_tb.f
TEST.calendar_soak   := ccd_calendar_tb    dv/unit/calendar/ccd_calendar_tb.f +operations=200000 +seed=7
TEST.tag_inc         := ccd_tag_inc_tb      dv/unit/tcont_sched/ccd_tag_inc_tb.f
TEST.tcont_sched     := ccd_tcont_sched_tb  dv/unit/tcont_sched/ccd_tcont_sched_tb.f
TEST.tenant_sched    := ccd_tenant_sched_tb dv/unit/tenant_sched/ccd_tenant_sched_tb.f
TEST.host            := ccd_host_tb        dv/unit/host/ccd_host_tb.f
TEST.model           := ccd_model_tb       dv/unit/model/ccd_model_tb.f +frames=600
TEST.model_share     := ccd_model_tb       dv/unit/model/ccd_model_tb.f +share
TEST.model_budget    := ccd_model_tb       dv/unit/model/ccd_model_tb.f +budget

# Top-level tests: TEST entries run in CI, LONG_TEST entries in test-long
include dv/tests.mk

# Coverage, with the directed tests of the coverage plan
include dv/coverage/coverage.mk

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs from dv/mutants/mutants.tsv, run on copies
# against the tests below, the units whose own tests pass
# -----------------------------------------------------------------------------

MUTANT_TESTS := ram_sp_rows ram_1r1w_grid fifo axis_slice reset_sync calendar \
  tag_inc tcont_sched tenant_sched packer host top_guaranteed top_fronthaul \
  top_small_demand

# Survivors reported but not failing the run, each with its reason
MUTANT_WAIVED.M07 := exchanges the flop and macro builds of one memory, which no test can tell apart by function
MUTANT_WAIVED.M25 := changes only the cost that ranks macro tilings, so the behaviour is unchanged
MUTANT_KNOWN.M19  := per-ONU guaranteed count increment, a directed host test is owed
MUTANT_LISTED := $(patsubst MUTANT_WAIVED.%,%,$(filter MUTANT_WAIVED.%,$(.VARIABLES))) \
  $(patsubst MUTANT_KNOWN.%,%,$(filter MUTANT_KNOWN.%,$(.VARIABLES)))

# -----------------------------------------------------------------------------
# Known failures, run and reported but not failing CI
# KNOWN_FAILURE.test-name := reason
# -----------------------------------------------------------------------------

KNOWN_FAILURE.top_all_granted   := with a round of 80 words every build overruns, because a round end costs several port turns in the surplus phase

# -----------------------------------------------------------------------------
# Rules
# -----------------------------------------------------------------------------

BUILDS := $(sort $(patsubst BUILD.%,%,$(filter BUILD.%,$(.VARIABLES))))
TESTS  := $(sort $(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))
LONG_TESTS := $(sort $(patsubst LONG_TEST.%,%,$(filter LONG_TEST.%,$(.VARIABLES))))
$(foreach test,$(LONG_TESTS),$(eval TEST.$(test) := $(LONG_TEST.$(test))))

build_top     = $(word 1,$(BUILD.$1))
build_list    = $(word 2,$(BUILD.$1))
build_options = $(wordlist 3,$(words $(BUILD.$1)),$(BUILD.$1))

MACRO_MODELS   := $(shell grep -v '^//' rtl/ccd_macros_sim.f)
REQUIRED_TOOLS += verilator slang verible-verilog-format

include tools/tools.mk
include dv/formal/formal.mk

.PHONY: all lint test test-long mutants elab tools format clean FORCE
all: lint test elab

tools:
	@for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done

lint: $(addprefix lint.,$(BUILDS))
lint.%: FORCE
	@echo "lint $*: $(BUILD.$*)"
	@verilator --lint-only -Wall --quiet rtl/lint_waivers.vlt -f rtl/ccd_macros_sim.f \
	  -f $(call build_list,$*) --top-module $(call build_top,$*) $(call build_options,$*)
	@slang --quiet -f rtl/ccd_macros_sim.f -f $(call build_list,$*) \
	  --top $(call build_top,$*) $(call build_options,$*)

test:
	@rm -rf build/test/_build $(TESTS:%=build/test/%/result)
	@$(MAKE) --no-print-directory -j$(JOBS) $(TESTS:%=build/test/%/result)
	@dv/run_test.sh --summary $(TESTS)

# Full-length runs, outside CI because of their simulation time
test-long:
	@rm -rf build/test/_build $(LONG_TESTS:%=build/test/%/result)
	@$(MAKE) --no-print-directory -j$(JOBS) $(LONG_TESTS:%=build/test/%/result)
	@dv/run_test.sh --summary $(LONG_TESTS)

build/test/%/result: FORCE
	@SHARE_BUILD=1 KNOWN_FAILURE="$(KNOWN_FAILURE.$*)" dv/run_test.sh $* $(TEST.$*)

mutants:
	@MUTANT_TESTS="$(MUTANT_TESTS)" MUTANT_LISTED="$(MUTANT_LISTED)" dv/mutants/run.sh

elab: $(addprefix elab.,$(BUILDS))
elab.%: FORCE
	@echo "elab $*: $(BUILD.$*)"
	@$(call elab_command,$*)

FORMAT_FILES ?= $(shell git ls-files '*.sv')
format:
	verible-verilog-format --inplace $(FORMAT_FILES)

clean:
	rm -rf build

SYNTH_BUILD ?= top

.PHONY: synth
synth:
	@test "$(origin synth_command)" != undefined || { echo "ERROR: no synthesis command is defined"; exit 1; }
	@test -n "$(BUILD.$(SYNTH_BUILD))" || { echo "ERROR: no build named $(SYNTH_BUILD)"; exit 1; }
	@$(call synth_command,$(SYNTH_BUILD))
