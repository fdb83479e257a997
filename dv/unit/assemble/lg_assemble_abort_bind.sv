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
    .ctx_job        (u_deliver.ctx_job_reg)
);
