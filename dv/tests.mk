# =============================================================================
# tests.mk
# Top-level tests of ccd_top, one line each for the test list
# =============================================================================

TEST.top_guaranteed           := ccd_tb_top dv/tb/ccd_tb.f +test=guaranteed +seed=1
TEST.top_guaranteed_ready     := ccd_tb_top dv/tb/ccd_tb.f +test=guaranteed +seed=2 +ready=70 +frames=40
TEST.top_occupancy_bound      := ccd_tb_top dv/tb/ccd_tb.f +test=occupancy_bound +seed=1
TEST.top_stale_report         := ccd_tb_top dv/tb/ccd_tb.f +test=stale_report +seed=1
TEST.top_backpressure_overrun := ccd_tb_top dv/tb/ccd_tb.f +test=backpressure_overrun +seed=1
TEST.top_reset_traffic        := ccd_tb_top dv/tb/ccd_tb.f +test=reset_traffic +seed=1
TEST.top_malformed            := ccd_tb_top dv/tb/ccd_tb.f +test=malformed +seed=1
TEST.top_full_load            := ccd_tb_top dv/tb/ccd_tb.f +test=full_load +seed=1
TEST.top_all_granted          := ccd_tb_top dv/tb/ccd_tb.f +test=all_granted +seed=1
TEST.top_reconfig             := ccd_tb_top dv/tb/ccd_tb.f +test=reconfig +seed=1
TEST.top_reconfig_ready       := ccd_tb_top dv/tb/ccd_tb.f +test=reconfig +seed=3 +ready=60 +frames=40
TEST.top_fronthaul            := ccd_tb_top dv/tb/ccd_tb.f +test=fronthaul +seed=1
TEST.top_quiet_window         := ccd_tb_top dv/tb/ccd_tb.f +test=quiet_window +seed=1
TEST.top_calendar_wrap        := ccd_tb_top dv/tb/ccd_tb.f +test=calendar_wrap +seed=1
TEST.top_tenant_delete        := ccd_tb_top dv/tb/ccd_tb.f +test=tenant_delete +seed=1
TEST.top_move_report          := ccd_tb_top dv/tb/ccd_tb.f +test=move_report +seed=1
TEST.top_merge_frame_end      := ccd_tb_top dv/tb/ccd_tb.f +test=merge_frame_end +seed=1
TEST.top_weight_raise         := ccd_tb_top dv/tb/ccd_tb.f +test=weight_raise +seed=1
