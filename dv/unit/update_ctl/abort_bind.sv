// Abort progress checker on the control half
bind lg_update_ctl lg_update_abort_sva #(
    .JobW(JOB_W)
) u_abort_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort_valid   (abort_valid),
    .abort_mask    (abort_mask),
    .slot_busy     (u_slots.busy_reg),
    .slot_job      (u_slots.job_reg),
    .context_active(u_jobs.active_reg),
    .context_job   (u_jobs.job_reg),
    .update_q_busy (update_q_busy)
);
