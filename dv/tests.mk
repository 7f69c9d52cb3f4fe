# =============================================================================
# tests.mk
# Top-level tests of ccd_top, one line each for the test list
# =============================================================================

# -----------------------------------------------------------------------------
# Short runs for CI
# A test fails when its run is too short to reach the events it checks
# -----------------------------------------------------------------------------

# The guaranteed and reconfiguration runs with a slow grant stream, the
# statistics snapshot without a stall and the tenant deletion run only at full
# length, because their lines, branches and cover points are all reached by
# the runs below, and CI must fit its two-core budget.

TEST.top_guaranteed           := ccd_tb_top dv/tb/ccd_tb.f +test=guaranteed +seed=1 +frames=8
TEST.top_occupancy_bound      := ccd_tb_top dv/tb/ccd_tb.f +test=occupancy_bound +seed=1 +frames=8
TEST.top_stale_report         := ccd_tb_top dv/tb/ccd_tb.f +test=stale_report +seed=1 +frames=8
TEST.top_backpressure_overrun := ccd_tb_top dv/tb/ccd_tb.f +test=backpressure_overrun +seed=1 +frames=11
TEST.top_reset_traffic        := ccd_tb_top dv/tb/ccd_tb.f +test=reset_traffic +seed=1 +frames=6
TEST.top_malformed            := ccd_tb_top dv/tb/ccd_tb.f +test=malformed +seed=1 +frames=8
TEST.top_full_load            := ccd_tb_top dv/tb/ccd_tb.f +test=full_load +seed=1 +frames=4
TEST.top_all_granted          := ccd_tb_top dv/tb/ccd_tb.f +test=all_granted +seed=1 +frames=8
TEST.top_reconfig             := ccd_tb_top dv/tb/ccd_tb.f +test=reconfig +seed=1 +frames=6
TEST.top_fronthaul            := ccd_tb_top dv/tb/ccd_tb.f +test=fronthaul +seed=1 +frames=8
TEST.top_quiet_window         := ccd_tb_top dv/tb/ccd_tb.f +test=quiet_window +seed=1 +frames=6
TEST.top_calendar_wrap        := ccd_tb_top dv/tb/ccd_tb.f +test=calendar_wrap +seed=1 +frames=10
TEST.top_move_report          := ccd_tb_top dv/tb/ccd_tb.f +test=move_report +seed=1 +frames=10
TEST.top_move_idle            := ccd_tb_top dv/tb/ccd_tb.f +test=move_idle +seed=1 +frames=12
TEST.top_merge_frame_end      := ccd_tb_top dv/tb/ccd_tb.f +test=merge_frame_end +seed=1 +frames=8
TEST.top_weight_raise         := ccd_tb_top dv/tb/ccd_tb.f +test=weight_raise +seed=1 +frames=6
TEST.top_budget16             := ccd_tb_top dv/tb/ccd_tb.f +test=budget +seed=1 +frames=4
TEST.top_small_demand         := ccd_tb_top dv/tb/ccd_tb.f +test=small_demand +seed=1 +frames=16
TEST.top_worst_case           := ccd_tb_top dv/tb/ccd_tb.f +test=worst_case +seed=1 +frames=3
TEST.top_stats_snapshot_stall := ccd_tb_top dv/tb/ccd_tb.f +test=stats_snapshot +seed=1 +stall +frames=4
TEST.top_early_sync_pass      := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=pass +seed=1 +frames=8
TEST.top_early_sync_surplus   := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=surplus +seed=1 +frames=8
TEST.top_early_sync_packing   := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=packing +seed=1 +frames=8
TEST.top_early_sync_boundary  := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=boundary +offset_step=2 +seed=1 +frames=2
TEST.top_early_sync_capacity  := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=capacity +seed=1 +frames=2
TEST.top_sync_last_record     := ccd_tb_top dv/tb/ccd_tb.f +test=sync_last_record +seed=1 +frames=2
TEST.top_reset_short          := ccd_tb_top dv/tb/ccd_tb.f +test=reset_traffic +short +seed=1 +frames=3
TEST.top_review_select_wait   := ccd_tb_top dv/tb/ccd_tb.f +test=review_select_wait +seed=1 +frames=12
TEST.top_review_select_order  := ccd_tb_top dv/tb/ccd_tb.f +test=review_select_order +seed=1 +frames=12
TEST.top_review_close_take    := ccd_tb_top dv/tb/ccd_tb.f +test=review_close_take +seed=1 +frames=16
TEST.top_review_chain_budget  := ccd_tb_top dv/tb/ccd_tb.f +test=review_chain_budget +seed=1 +frames=6
TEST.top_review_chain_budget_aligned := ccd_tb_top dv/tb/ccd_tb.f +test=review_chain_budget +seed=1 +aligned +frames=6
TEST.top_review_late_drain    := ccd_tb_top dv/tb/ccd_tb.f +test=review_late_drain +seed=1 +frames=8
TEST.top_review_late_owed     := ccd_tb_top dv/tb/ccd_tb.f +test=review_late_owed +seed=1 +frames=2
TEST.top_review_spent_hold    := ccd_tb_top dv/tb/ccd_tb.f +test=review_spent_hold +seed=1 +frames=6
TEST.top_review_move_all      := ccd_tb_top dv/tb/ccd_tb.f +test=review_move_all +seed=1 +frames=4
TEST.top_review_weight_toggle := ccd_tb_top dv/tb/ccd_tb.f +test=review_weight_toggle +seed=1 +frames=3
TEST.top_review_overflow_walk := ccd_tb_top dv/tb/ccd_tb.f +test=review_overflow_walk +seed=1 +frames=4
TEST.top_review_overflow_spike := ccd_tb_top dv/tb/ccd_tb.f +test=review_overflow_spike +seed=1 +frames=6
TEST.top_review_overflow_mass := ccd_tb_top dv/tb/ccd_tb.f +test=review_overflow_mass +seed=1 +frames=7
TEST.top_review_r32_tenants   := ccd_tb_top dv/tb/ccd_tb.f +test=review_r32_tenants +seed=1 +frames=12

# Full load at six settings of the sweep, a commit in every frame. The other
# settings run only at full length, to keep CI within its two-core budget.
TEST.top_sweep_r32_g32       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=32 +grain=32 +frames=3
TEST.top_sweep_r80_g64       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=80 +grain=64 +frames=3
TEST.top_sweep_r128_g4096    := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=4096 +frames=3
TEST.top_sweep_r1024_g32     := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=32 +frames=3
TEST.top_sweep_r38880_g4096  := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=38880 +grain=4096 +frames=3
TEST.top_sweep_r1024_g64_mix := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=64 +mix +frames=3

# Start order in CI, longest run first, from the run times of the last CI run.
# Tests not named here start after these.
TOP_TEST_ORDER := top_stale_report top_cover_host top_reset_traffic top_full_load \
  top_sweep_r38880_g4096 top_sweep_r1024_g32 top_sweep_r1024_g64_mix \
  top_fronthaul top_backpressure_overrun top_reconfig \
  top_stats_snapshot_stall top_weight_raise top_quiet_window \
  top_small_demand top_occupancy_bound top_guaranteed top_move_report \
  top_worst_case top_all_granted top_calendar_wrap top_malformed top_merge_frame_end \
  top_cover_reset_phases

# -----------------------------------------------------------------------------
# Full-length runs, outside CI
# -----------------------------------------------------------------------------

LONG_TEST.top_guaranteed_long           := ccd_tb_top dv/tb/ccd_tb.f +test=guaranteed +seed=1 +frames=200
LONG_TEST.top_guaranteed_ready_long     := ccd_tb_top dv/tb/ccd_tb.f +test=guaranteed +seed=2 +ready=70 +frames=40
LONG_TEST.top_occupancy_bound_long      := ccd_tb_top dv/tb/ccd_tb.f +test=occupancy_bound +seed=1 +frames=100
LONG_TEST.top_stale_report_long         := ccd_tb_top dv/tb/ccd_tb.f +test=stale_report +seed=1 +frames=60
LONG_TEST.top_backpressure_overrun_long := ccd_tb_top dv/tb/ccd_tb.f +test=backpressure_overrun +seed=1 +frames=20
LONG_TEST.top_reset_traffic_long        := ccd_tb_top dv/tb/ccd_tb.f +test=reset_traffic +seed=1 +frames=10
LONG_TEST.top_malformed_long            := ccd_tb_top dv/tb/ccd_tb.f +test=malformed +seed=1 +frames=16
LONG_TEST.top_full_load_long            := ccd_tb_top dv/tb/ccd_tb.f +test=full_load +seed=1 +frames=64
LONG_TEST.top_full_load_soak            := ccd_tb_top dv/tb/ccd_tb.f +test=full_load +seed=1 +frames=200
LONG_TEST.top_budget16_long             := ccd_tb_top dv/tb/ccd_tb.f +test=budget +seed=1 +frames=18
LONG_TEST.top_all_granted_long          := ccd_tb_top dv/tb/ccd_tb.f +test=all_granted +seed=1 +frames=128
LONG_TEST.top_all_granted_w32           := ccd_tb_top dv/tb/ccd_tb.f +test=all_granted +seed=1 +tcont_weight=32 +frames=8
LONG_TEST.top_early_sync_pass_shift5      := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=pass +shift=5 +seed=1 +frames=8
LONG_TEST.top_early_sync_surplus_shift3   := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=surplus +shift=3 +seed=1 +frames=8
LONG_TEST.top_early_sync_surplus_shift401 := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=surplus +shift=401 +seed=1 +frames=8
LONG_TEST.top_early_sync_packing_shift3   := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=packing +shift=3 +seed=1 +frames=8
LONG_TEST.top_early_sync_boundary_every  := ccd_tb_top dv/tb/ccd_tb.f +test=early_sync +cut=boundary +seed=1 +frames=4
LONG_TEST.top_reconfig_long             := ccd_tb_top dv/tb/ccd_tb.f +test=reconfig +seed=1 +frames=200
LONG_TEST.top_reconfig_ready_long       := ccd_tb_top dv/tb/ccd_tb.f +test=reconfig +seed=3 +ready=60 +frames=40
LONG_TEST.top_fronthaul_long            := ccd_tb_top dv/tb/ccd_tb.f +test=fronthaul +seed=1 +frames=40
LONG_TEST.top_quiet_window_long         := ccd_tb_top dv/tb/ccd_tb.f +test=quiet_window +seed=1 +frames=24
LONG_TEST.top_calendar_wrap_long        := ccd_tb_top dv/tb/ccd_tb.f +test=calendar_wrap +seed=1 +frames=120
LONG_TEST.top_tenant_delete_long        := ccd_tb_top dv/tb/ccd_tb.f +test=tenant_delete +seed=1 +frames=30
LONG_TEST.top_move_report_long          := ccd_tb_top dv/tb/ccd_tb.f +test=move_report +seed=1 +frames=24
LONG_TEST.top_merge_frame_end_long      := ccd_tb_top dv/tb/ccd_tb.f +test=merge_frame_end +seed=1 +frames=24
LONG_TEST.top_weight_raise_long         := ccd_tb_top dv/tb/ccd_tb.f +test=weight_raise +seed=1 +frames=30
LONG_TEST.top_worst_case_long           := ccd_tb_top dv/tb/ccd_tb.f +test=worst_case +seed=1 +frames=64
LONG_TEST.top_stats_snapshot_long       := ccd_tb_top dv/tb/ccd_tb.f +test=stats_snapshot +seed=1 +frames=64
LONG_TEST.top_stats_snapshot_stall_long := ccd_tb_top dv/tb/ccd_tb.f +test=stats_snapshot +seed=1 +stall +frames=16
LONG_TEST.top_review_move_all_long      := ccd_tb_top dv/tb/ccd_tb.f +test=review_move_all +seed=1 +frames=32
LONG_TEST.top_review_weight_toggle_long := ccd_tb_top dv/tb/ccd_tb.f +test=review_weight_toggle +seed=1 +frames=40
LONG_TEST.top_review_r32_tenants_seed10 := ccd_tb_top dv/tb/ccd_tb.f +test=review_r32_tenants +seed=10 +frames=12

# Full load at each round and grain of the sweep, a commit in every frame
LONG_TEST.top_sweep_r32_g32_long       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=32 +grain=32 +frames=32
LONG_TEST.top_sweep_r32_g64_long       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=32 +grain=64 +frames=32
LONG_TEST.top_sweep_r32_g4096_long     := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=32 +grain=4096 +frames=32
LONG_TEST.top_sweep_r80_g32_long       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=80 +grain=32 +frames=32
LONG_TEST.top_sweep_r80_g64_long       := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=80 +grain=64 +frames=32
LONG_TEST.top_sweep_r80_g4096_long     := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=80 +grain=4096 +frames=32
LONG_TEST.top_sweep_r128_g32_long      := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=32 +frames=32
LONG_TEST.top_sweep_r128_g64_long      := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=64 +frames=32
LONG_TEST.top_sweep_r128_g4096_long    := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=4096 +frames=32
LONG_TEST.top_sweep_r1024_g32_long     := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=32 +frames=32
LONG_TEST.top_sweep_r1024_g64_long     := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=64 +frames=32
LONG_TEST.top_sweep_r1024_g4096_long   := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=4096 +frames=32
LONG_TEST.top_sweep_r38880_g32_long    := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=38880 +grain=32 +frames=32
LONG_TEST.top_sweep_r38880_g64_long    := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=38880 +grain=64 +frames=32
LONG_TEST.top_sweep_r38880_g4096_long  := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=38880 +grain=4096 +frames=32
LONG_TEST.top_sweep_r32_g32_mix_long   := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=32 +grain=32 +mix +frames=32
LONG_TEST.top_sweep_r128_g32_mix_long  := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=32 +mix +frames=32
LONG_TEST.top_sweep_r128_g64_mix_long  := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=128 +grain=64 +mix +frames=32
LONG_TEST.top_sweep_r1024_g64_mix_long := ccd_tb_top dv/tb/ccd_tb.f +test=sweep +seed=1 +round=1024 +grain=64 +mix +frames=32

# -----------------------------------------------------------------------------
# Known failures of these tests, run and reported without failing CI
# KNOWN_FAILURE.test-name := reason
# KNOWN_ENDING.test-name  := checker, port P, frame F[; also checker ...]
# -----------------------------------------------------------------------------

KNOWN_FAILURE.top_review_late_drain := with 1,024 T-CONTs of one tenant at a round and grain of 32 words, the 256 T-CONTs served first go back to their calendar holding an allocation, so a select with the budget spent still sets aside the 767 T-CONTs ahead of them, and a dispatch that ends a round takes four port turns; build_within_deadline_a fails on the port 0 map of frame 4, and the run stops there
KNOWN_ENDING.top_review_late_drain  := build_within_deadline_a, port 0, frame 4

# Known failure of the 32-word tenant case on a seed that make test does not run
KNOWN_FAILURE.top_review_r32_tenants_seed10 := with 30 to 60 reporting T-CONTs in 2 to 8 tenants on every port at a round and grain of 32 words and queues that grow by 2,000 to 4,000 words a frame, the port 3 map of frame 4 is not sent 34,000 cycles after its sync on seed 10, and the run stops there
KNOWN_ENDING.top_review_r32_tenants_seed10  := build_within_deadline_a, port 3, frame 4

# Known failure of the full-length sweep, from its run on this revision
KNOWN_FAILURE.top_sweep_r32_g32_mix_long := build past the deadline at a round and grain of 32 words with heavy and light T-CONTs: build_within_deadline_a fails at cycle 336,065 on the port 0 map of frame 4, the first after the queues are primed, and the run stops there, before its measured frames
KNOWN_ENDING.top_sweep_r32_g32_mix_long  := build_within_deadline_a, port 0, frame 4
