`include "lg_defines.vh"

// Job context of one unit: the unit's own slice of each job slot's record.
// Admission writes a slot once, in the same cycle as lg_queue sets the slot's
// valid bit, and the slot is read only while its job is valid. The read
// ports are plain multiplexers, so a port read at a constant job number is a
// wire. The reset, the read valids and job_valid are looked at only by the
// bound checker.
module lg_job_ctx #(
    parameter WIDTH    = 8,
    parameter READS    = 1,
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [   NUM_JOBS-1:0] job_valid,
    input  wire                   wr_valid,
    input  wire [      JOB_W-1:0] wr_job,
    input  wire [      WIDTH-1:0] wr_data,
    input  wire [      READS-1:0] rd_valid,
    input  wire [READS*JOB_W-1:0] rd_job,
    output wire [READS*WIDTH-1:0] rd_data
);

    reg [WIDTH-1:0] ctx_reg[0:NUM_JOBS-1];

    always @(posedge clk) begin
        if (wr_valid) begin
            ctx_reg[wr_job] <= wr_data;
        end
    end

    genvar r;
    generate
        for (r = 0; r < READS; r = r + 1) begin : g_read
            assign rd_data[r*WIDTH+:WIDTH] = ctx_reg[rd_job[r*JOB_W+:JOB_W]];
        end
    endgenerate

endmodule
