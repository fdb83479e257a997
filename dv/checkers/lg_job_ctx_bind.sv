// Job context checker on every context, top level and unit testbenches alike
bind lg_job_ctx lg_job_ctx_chk #(
    .READS   (READS),
    .NUM_JOBS(NUM_JOBS),
    .JOB_W   (JOB_W)
) u_job_ctx_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_valid(job_valid),
    .wr_valid (wr_valid),
    .wr_job   (wr_job),
    .rd_valid (rd_valid),
    .rd_job   (rd_job)
);
