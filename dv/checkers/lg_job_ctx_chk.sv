// Job context use: written only into a free slot, read only at a valid one
module lg_job_ctx_chk #(
    parameter READS    = 1,
    parameter NUM_JOBS = 32,
    parameter JOB_W    = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   NUM_JOBS-1:0] job_valid,
    input logic                   wr_valid,
    input logic [      JOB_W-1:0] wr_job,
    input logic [      READS-1:0] rd_valid,
    input logic [READS*JOB_W-1:0] rd_job
);

    // The slot state is known from the cycle after reset. A 2-state flag
    // starts at zero, so it is never random before the first reset.
    bit known;
    always_ff @(posedge clk) begin
        known <= rst_n;
    end

    a_write_free :
    assert property (@(posedge clk) rst_n && known && wr_valid |-> !job_valid[wr_job])
    else $error("job context written into valid slot %0d", wr_job);

    for (genvar r = 0; r < READS; r++) begin : g_read
        a_read_valid :
        assert property (@(posedge clk) rst_n && known && rd_valid[r] |-> job_valid[rd_job[r*JOB_W+:JOB_W]])
        else $error("job context read %0d at slot %0d, which holds no job", r, rd_job[r*JOB_W+:JOB_W]);
    end

endmodule
