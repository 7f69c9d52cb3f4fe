# =============================================================================
# Makefile
# Lint, unit tests and elaboration of the block
# =============================================================================

SHELL := bash
JOBS  ?= $(shell nproc)

# One job server for every step, parallel unless the caller gave -j
ifeq ($(filter -j%,$(MAKEFLAGS)),)
  MAKEFLAGS += -j$(JOBS)
endif
MAKEFLAGS += --output-sync=target

# Compiler cache of the simulation builds, shared with the mutant copies
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR := 1

# -----------------------------------------------------------------------------
# Shipped builds
# BUILD.name := top file-list [-Gparameter=value ...]
# A unit build takes the parameters that ccd_top gives its instance.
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
BUILD.frame_seq      := ccd_frame_seq   rtl/ccd_backend.f -GUNITS=10 -GFLIP_UNIT=0
BUILD.placer         := ccd_placer      rtl/ccd_backend.f
BUILD.packer         := ccd_packer      rtl/ccd_backend.f
BUILD.map_writer     := ccd_map_writer  rtl/ccd_backend.f
BUILD.cfg_read_share := ccd_cfg_read_share rtl/ccd_backend.f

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
# The host run takes seconds, so its build leaves out the gate optimization,
# which takes ten minutes on this testbench, and compiles the model without
# C++ optimization, which makes its compile four times cheaper.
TEST.host            := ccd_host_tb        dv/unit/host/ccd_host_tb.f -fno-gate -CFLAGS -O0
# The sequencer run with the bank is built the same way.
TEST.frame_seq       := ccd_frame_seq_tb   dv/unit/frame_seq/ccd_frame_seq_tb.f -fno-gate -CFLAGS -O0
TEST.model           := ccd_model_tb       dv/unit/model/ccd_model_tb.f +frames=600
TEST.model_share     := ccd_model_tb       dv/unit/model/ccd_model_tb.f +share
TEST.model_budget    := ccd_model_tb       dv/unit/model/ccd_model_tb.f +budget
TEST.model_calendar  := ccd_model_calendar_tb dv/unit/model/ccd_model_calendar_tb.f
TEST.model_lag       := ccd_model_lag_tb   dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=24
TEST.model_lag_r32_g32 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=24 +round=32 +grain=32
TEST.model_lag_budget56 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=24 +assured=200 +light=300 +overhead=24
TEST.model_overflow_mass := ccd_model_review_tb dv/unit/model/ccd_model_review_tb.f +case=overflow_mass +frames=7

# The model's T-CONT lag over the 200 frames of the full-load soak, without the RTL
LONG_TEST.model_lag_soak         := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200
LONG_TEST.model_lag_soak_r32_g32 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32
LONG_TEST.model_lag_soak_r32_g32_mix := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32 +mix
LONG_TEST.model_lag_soak_r1024_g4096 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=1024 +grain=4096
LONG_TEST.model_lag_soak_r64_g4096 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=64 +grain=4096
LONG_TEST.model_lag_soak_r48_g48 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=48 +grain=48

# Every burst overhead 0 or 8 words, so max_alloc + HMAX is below the 94
# words from which the tenant bound is derived
LONG_TEST.model_lag_soak_r32_g32_h0 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32 +overhead=0
LONG_TEST.model_lag_soak_r32_g32_h8 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32 +overhead=8
LONG_TEST.model_lag_soak_r48_g48_h0 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=48 +grain=48 +overhead=0

# Assured words on 240 or 250 T-CONTs of tenants 0 to 7 leave 16 or 6
# allocations of the budget for the surplus phase
LONG_TEST.model_lag_soak_budget16 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32 +assured=240
LONG_TEST.model_lag_soak_budget6  := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +round=32 +grain=32 +assured=250

# Assured words on 200 T-CONTs of tenants 0 to 7 leave 56 allocations for
# 300 T-CONTs of 16 to 80 words a frame in tenants 8 to 11, at random weights
LONG_TEST.model_lag_soak_budget56 := ccd_model_lag_tb dv/unit/model/ccd_model_lag_tb.f +seed=1 +frames=200 +assured=200 +light=300 +overhead=24

# The weight toggle and overflow walk review cases on the model alone
LONG_TEST.model_weight_toggle := ccd_model_review_tb dv/unit/model/ccd_model_review_tb.f +case=weight_toggle +frames=200
LONG_TEST.model_overflow_walk := ccd_model_review_tb dv/unit/model/ccd_model_review_tb.f +case=overflow_walk +frames=24
LONG_TEST.model_overflow_walk_equal := ccd_model_review_tb dv/unit/model/ccd_model_review_tb.f +case=overflow_walk +frames=24 +step=0 +round=2048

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
  top_small_demand top_backpressure_overrun

# Survivors reported but not failing the run, each with its reason
MUTANT_WAIVED.M07 := exchanges the flop and macro builds of one memory, which no test can tell apart by function
MUTANT_WAIVED.M25 := changes only the cost that ranks macro tilings, so the behaviour is unchanged
MUTANT_LISTED := $(patsubst MUTANT_WAIVED.%,%,$(filter MUTANT_WAIVED.%,$(.VARIABLES))) \
  $(patsubst MUTANT_KNOWN.%,%,$(filter MUTANT_KNOWN.%,$(.VARIABLES)))

# -----------------------------------------------------------------------------
# Known failures, run and reported but not failing CI
# KNOWN_FAILURE.test-name := reason
# KNOWN_ENDING.test-name  := checker, port P, frame F[; also checker ...]
# -----------------------------------------------------------------------------

KNOWN_FAILURE.model_lag_soak_r32_g32_mix := with heavy and light T-CONTs at a round and grain of 32 words the allocation budget is spent in every frame and T-CONTs are set aside, which is outside the conditions of the Test Plan's T-CONT bound, and the model's T-CONT lag exceeds that bound from frame 112 and reaches 4,482.5 words against 2,331.8 (T-CONT 393, frame 158), while its tenant lag stays within 80 words at 41.1
KNOWN_ENDING.model_lag_soak_r32_g32_mix := tcont_lag_bound, port 0, frame 112, T-CONT 713
KNOWN_FAILURE.model_lag_soak_r32_g32_h0 := max_alloc + HMAX is 32, below the 94 words from which the tenant bound is derived, and a dispatch stays at 32 words or more, so the model's tenant lag exceeds 32 words from frame 13 and reaches 34.4, and its T-CONT lag exceeds the Test Plan's bound from frame 174 and reaches 2,129.8 words against 1,871.2 (T-CONT 954, frame 178)
KNOWN_ENDING.model_lag_soak_r32_g32_h0 := tenant_lag_bound, port 0, frame 13, tenant 10; also tcont_lag_bound
KNOWN_FAILURE.model_lag_soak_r32_g32_h8 := max_alloc + HMAX is 40, below the 94 words from which the tenant bound is derived, and a dispatch stays at 32 words or more, so the model's tenant lag exceeds 40 words in frame 83 and reaches 43.5, while its T-CONT lag stays within the Test Plan's bound
KNOWN_ENDING.model_lag_soak_r32_g32_h8 := tenant_lag_bound, port 0, frame 83, tenant 1
KNOWN_FAILURE.model_lag_soak_r48_g48_h0 := max_alloc + HMAX is 48, below the 94 words from which the tenant bound is derived, the dispatch limit of 32 words cuts every 48-word round in two, and T-CONTs are set aside in every frame, which is outside the conditions of the Test Plan's T-CONT bound, so the model's T-CONT lag exceeds that bound from frame 97 and reaches 2,891.1 words against 1,950.3 (T-CONT 762, frame 166), while its tenant lag stays within 48 words at 35.4
KNOWN_ENDING.model_lag_soak_r48_g48_h0 := tcont_lag_bound, port 0, frame 97, T-CONT 762
KNOWN_FAILURE.model_lag_soak_budget16 := the 16 allocations left by the guaranteed ones are spent early in every frame, so T-CONTs are set aside, which is outside the conditions of the Test Plan's T-CONT bound, and the model's T-CONT lag exceeds that bound from frame 33 and reaches 19,428.0 words against 2,068.4 (T-CONT 14, frame 212), while the budget reserve keeps BUDGET_SHORT clear and the tenant lag within 80 words at 43.3
KNOWN_ENDING.model_lag_soak_budget16 := tcont_lag_bound, port 0, frame 33, T-CONT 14
KNOWN_FAILURE.model_lag_soak_budget6 := the 6 allocations left by the guaranteed ones are fewer than the 8 tenants marked as needy, so BUDGET_SHORT is set in all 1,600 builds and the tenant bound is outside its conditions, and the model's tenant lag reaches 3,572.2 words against 80 from frame 13 and its T-CONT lag 19,099.9 words against 2,067.7
KNOWN_ENDING.model_lag_soak_budget6 := tenant_lag_bound, port 0, frame 13, tenant 8; also tcont_lag_bound
KNOWN_FAILURE.model_lag_budget56 := assured words on 200 T-CONTs of tenants 0 to 7 leave 56 allocations, and tenants 8 to 11 hold 300 T-CONTs of 16 to 80 words a frame, which run out of demand within a few dispatches, so each of these needy tenants uses its one reserved allocation, is not marked again and sits out once the budget is spent, so BUDGET_SHORT is set in all 192 builds and the tenant bound is outside its conditions, and the model's tenant lag exceeds 1,048 words from frame 13 (tenant 10, 1,177.9) and reaches 59,150.5 (tenant 11, frame 36), while its T-CONT lag stays within the Test Plan's bound
KNOWN_ENDING.model_lag_budget56 := tenant_lag_bound, port 0, frame 13, tenant 10
KNOWN_FAILURE.model_lag_soak_budget56 := assured words on 200 T-CONTs of tenants 0 to 7 leave 56 allocations, and tenants 8 to 11 hold 300 T-CONTs of 16 to 80 words a frame, which run out of demand within a few dispatches, so each of these needy tenants uses its one reserved allocation, is not marked again and sits out once the budget is spent, so BUDGET_SHORT is set in all 1,600 builds and the tenant bound is outside its conditions, and the model's tenant lag exceeds 1,048 words from frame 13 and grows with the run to 477,788.2 (tenant 11, frame 212), and its T-CONT lag exceeds the Test Plan's bound from frame 70 and reaches 18,870.5 words against 5,555.3 (T-CONT 443, frame 212)
KNOWN_ENDING.model_lag_soak_budget56 := tenant_lag_bound, port 0, frame 13, tenant 10; also tcont_lag_bound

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

# -----------------------------------------------------------------------------
# Simulation builds and tests
# -----------------------------------------------------------------------------

# Tests with the same top, file list and build options share one build in
# build/sim, named after them. Each make run builds it once.
space := $(subst ,, )
test_build_words = $(filter-out +%,$(TEST.$1))
test_plusargs    = $(filter +%,$(TEST.$1))
test_build       = $(subst =,_,$(subst $(space),,$(word 1,$(TEST.$1)).$(basename \
  $(notdir $(word 2,$(TEST.$1))))$(wordlist 3,99,$(call test_build_words,$1))))
$(foreach test,$(TESTS) $(LONG_TESTS),\
  $(eval SIM.$(call test_build,$(test)) := $(call test_build_words,$(test))))

# Longest first: the top-level runs, which share the longest build, in the
# order of TOP_TEST_ORDER, then the units with the longest builds
SLOW_UNIT_TESTS := host tenant_sched calendar_soak calendar tcont_sched model
TEST_ORDER := $(filter $(TESTS),$(TOP_TEST_ORDER)) \
  $(filter-out $(TOP_TEST_ORDER),$(filter top_%,$(TESTS))) \
  $(filter $(TESTS),$(SLOW_UNIT_TESTS)) $(filter-out top_% $(SLOW_UNIT_TESTS),$(TESTS))

test: $(TEST_ORDER:%=build/test/%/result)
	@dv/run_test.sh --summary $(TESTS)

# Full-length runs, outside CI because of their simulation time
test-long: export SIM_TIMEOUT := 14400
test-long: $(LONG_TESTS:%=build/test/%/result)
	@dv/run_test.sh --summary $(LONG_TESTS)

build/sim/%/sim: FORCE
	+@dv/run_test.sh --build $* $(SIM.$*)

.SECONDEXPANSION:
build/test/%/result: build/sim/$$(call test_build,$$*)/sim FORCE
	@KNOWN_FAILURE="$(KNOWN_FAILURE.$*)" KNOWN_ENDING="$(KNOWN_ENDING.$*)" dv/run_test.sh --run $* $(call test_build,$*) \
	  $(call test_plusargs,$*)

# Each mutant runs on a copy once the clean build of its test has filled the
# compiler cache
MUTANT_TABLE := dv/mutants/mutants.tsv
$(foreach row,$(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$7 }' $(MUTANT_TABLE)),\
  $(eval MUTANT_TEST.$(word 1,$(subst :, ,$(row))) := $(word 2,$(subst :, ,$(row)))))
MUTANT_IDS ?= $(sort $(foreach id,$(patsubst MUTANT_TEST.%,%,$(filter MUTANT_TEST.%,$(.VARIABLES))),\
  $(if $(filter $(MUTANT_TEST.$(id)),$(MUTANT_TESTS)),$(id))))
# Longest first: mutants of the top-level tests, then of the slow units
mutant_rank = $(if $(filter top_%,$(MUTANT_TEST.$1)),1,$(if $(filter \
  $(SLOW_UNIT_TESTS),$(MUTANT_TEST.$1)),2,3))
MUTANT_ORDER := $(foreach rank,1 2 3,$(foreach id,$(MUTANT_IDS),\
  $(if $(filter $(rank),$(call mutant_rank,$(id))),$(id))))

mutants: $(MUTANT_ORDER:%=build/mutants/%/verdict)
	@MUTANT_LISTED="$(MUTANT_LISTED)" dv/mutants/run.sh --summary $(MUTANT_IDS)

build/mutants/%/verdict: build/sim/$$(call test_build,$$(MUTANT_TEST.$$*))/sim FORCE
	+@dv/mutants/run.sh --one $*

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
