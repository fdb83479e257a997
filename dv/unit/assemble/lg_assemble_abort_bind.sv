// Abort progress of the unit, at the specification's bound of 1,000 cycles
bind lg_assemble lg_assemble_abort_sva #(
    .Bound(1000),
    .JobW (JOB_W)
) u_abort_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort_valid    (abort_valid),
    .abort_mask     (abort_mask),
    .assemble_q_busy(assemble_q_busy),
    .ctx_valid      (u_deliver.ctx_valid_reg),
    .ctx_job        (u_deliver.ctx_job_reg),
    .lane_abort     (u_window.lane_abort_reg),
    .lane_offer     (u_window.lane_offer),
    .sel_fire       (u_window.sel_fire),
    .sel_lane       (u_window.lane_pick),
    .update_pick    (u_window.update_pick),
    .issue_go       (u_deliver.issue_fire || u_deliver.bypass_fire),
    .issue_lane     (u_deliver.issue_lane),
    .dl_valid       (dl_valid),
    .dl_ready       (dl_ready),
    .dl_update      (dl_update),
    .dl_lane        (dl_lane)
);
