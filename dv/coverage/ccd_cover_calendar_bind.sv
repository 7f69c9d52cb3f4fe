// ============================================================================
// ccd_cover_calendar_bind.sv  Calendar cover points, at the top and alone
// ============================================================================

bind ccd_calendar_plan ccd_cover_calendar u_ccd_cover_calendar (
    .clk                (clk),
    .rst_n              (rst_n),
    .look_valid         (look_valid_l2),
    .look_port          (look_l2.port),
    .look_walk_active   (look_l2.walk_active),
    .look_wait_done     (look_l2.wait_done),
    .look_may_raise     (look_l2.may_raise),
    .look_ready_nonempty(ready_nonempty_l2),
    .look_wait_occupied (look_l2.waiting.rotated[0]),
    .look_wait_late     (look_l2.waiting.late),
    .look_wait_not_due  (wait_not_due_l2),
    .look_step_kind     (step_l2.kind),
    .look_step_check    (step_l2.wait_check),
    .select_update      (pipe_plan_select_s3)
);
