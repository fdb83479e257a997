`include "lg_defines.vh"

// Job contexts of the update unit. A context follows one UPDATE job from
// intake until every index has ended, counting the indices ended and the
// error records written, and then reports the job to lg_queue. Error records
// of every source leave here on ue_*, and their write responses come back in
// request order.
module lg_update_jobs #(
    parameter JOB_W = `LG_JOB_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       abort_valid,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_active,
    // Context allocation at intake
    input  wire                       alloc_valid,
    input  wire [          JOB_W-1:0] alloc_job,
    // A job of an aborting queue, taken without a context
    input  wire                       cancel_valid,
    output wire                       free_any,
    output wire [                1:0] free_id,
    output wire [                3:0] ctx_aborted,
    output wire [ `LG_NUM_QUEUES-1:0] ctx_q_busy,
    // Front end events
    input  wire                       fe_row_valid,
    input  wire                       fe_skip_valid,
    input  wire                       fe_end_valid,
    input  wire [                1:0] fe_ctx,
    // An index applied without a record
    input  wire                       applied_valid,
    input  wire [                1:0] applied_ctx,
    // Error records; rec_new marks a record of the front end
    input  wire                       rec_valid,
    output wire                       rec_ready,
    input  wire                       rec_new,
    input  wire [                1:0] rec_ctx,
    input  wire [          JOB_W-1:0] rec_job,
    input  wire [      `LG_POS_W-1:0] rec_pos,
    input  wire [       `LG_EC_W-1:0] rec_cause,
    input  wire [                1:0] rec_resp,
    output wire                       ue_valid,
    input  wire                       ue_ready,
    output wire [          JOB_W-1:0] ue_job,
    output wire [      `LG_POS_W-1:0] ue_pos,
    output wire [       `LG_EC_W-1:0] ue_cause,
    output wire [                1:0] ue_resp,
    input  wire                       ue_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A failed record write still counts as written
    input  wire [                1:0] ue_done_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Completion
    output wire                       ujob_done_valid,
    output wire [          JOB_W-1:0] ujob_done_job,
    output wire [                7:0] ujob_done_status,
    output wire [`LG_UPD_COUNT_W-1:0] ujob_done_count,
    output wire [`LG_UPD_COUNT_W-1:0] ujob_done_errors
);

    localparam NCTX = 4;
    localparam OUT_W = 6;
    localparam CW = `LG_UPD_COUNT_W;

    reg  [     NCTX-1:0] active_reg;
    reg  [     NCTX-1:0] fe_done_reg;
    reg  [     NCTX-1:0] aborted_reg;
    reg  [    JOB_W-1:0] job_reg                            [0:NCTX-1];
    reg  [    OUT_W-1:0] out_reg                            [0:NCTX-1];
    reg  [       CW-1:0] ended_reg                          [0:NCTX-1];
    reg  [       CW-1:0] errors_reg                         [0:NCTX-1];

    // Record register toward lg_output
    reg                  ue_valid_reg;
    reg  [    JOB_W-1:0] ue_job_reg;
    reg  [`LG_POS_W-1:0] ue_pos_reg;
    reg  [ `LG_EC_W-1:0] ue_cause_reg;
    reg  [          1:0] ue_resp_reg;
    reg  [          1:0] ue_ctx_reg;

    // Contexts of the records whose write response is due
    wire                 pend_ready;
    wire                 pend_valid;
    wire [          1:0] pend_ctx;
    wire [          4:0] pend_count;
    wire                 ue_take = ue_valid_reg && ue_ready;
    wire                 rec_take = rec_valid && rec_ready;

    assign rec_ready = (!ue_valid_reg || ue_ready) && (pend_count < 5'd15);

    lg_fifo #(
        .WIDTH (2),
        .DEPTH (16),
        .ADDR_W(4)
    ) u_pend (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(ue_take),
        .s_ready(pend_ready),
        .s_data (ue_ctx_reg),
        .m_valid(pend_valid),
        .m_ready(ue_done_valid),
        .m_data (pend_ctx),
        .count  (pend_count)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            ue_valid_reg <= 1'b0;
        end else if (rec_take) begin
            ue_valid_reg <= 1'b1;
        end else if (ue_ready) begin
            ue_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rec_take) begin
            ue_job_reg   <= rec_job;
            ue_pos_reg   <= rec_pos;
            ue_cause_reg <= rec_cause;
            ue_resp_reg  <= rec_resp;
            ue_ctx_reg   <= rec_ctx;
        end
    end

    assign ue_valid = ue_valid_reg;
    assign ue_job   = ue_job_reg;
    assign ue_pos   = ue_pos_reg;
    assign ue_cause = ue_cause_reg;
    assign ue_resp  = ue_resp_reg;

    // Free context, lowest first
    reg           free_found;
    reg     [1:0] free_pick;
    integer       c;

    always @(*) begin
        free_found = 1'b0;
        free_pick  = 2'd0;
        for (c = NCTX - 1; c >= 0; c = c - 1) begin
            if (!active_reg[c]) begin
                free_found = 1'b1;
                free_pick  = c[1:0];
            end
        end
    end

    assign free_any = free_found;
    assign free_id  = free_pick;

    // Finished context, lowest first
    reg       done_found;
    reg [1:0] done_pick;

    always @(*) begin
        done_found = 1'b0;
        done_pick  = 2'd0;
        for (c = NCTX - 1; c >= 0; c = c - 1) begin
            if (active_reg[c] && fe_done_reg[c] && (out_reg[c] == {OUT_W{1'b0}})) begin
                done_found = 1'b1;
                done_pick  = c[1:0];
            end
        end
    end

    reg              done_valid_reg;
    reg  [JOB_W-1:0] done_job_reg;
    reg  [      7:0] done_status_reg;
    reg  [   CW-1:0] done_count_reg;
    reg  [   CW-1:0] done_errors_reg;

    // A cancelled job goes first and a finished context waits. Each cancel
    // uses up one offered job, so a context is never held back for long.
    wire             done_take = done_found && !cancel_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_valid_reg <= 1'b0;
        end else begin
            done_valid_reg <= done_found || cancel_valid;
        end
    end

    always @(posedge clk) begin
        if (cancel_valid) begin
            done_job_reg    <= alloc_job;
            done_count_reg  <= {CW{1'b0}};
            done_errors_reg <= {CW{1'b0}};
            done_status_reg <= `LG_CS_ABORTED;
        end else begin
            done_job_reg <= job_reg[done_pick];
            done_count_reg <= ended_reg[done_pick];
            done_errors_reg <= errors_reg[done_pick];
            done_status_reg <= aborted_reg[done_pick] ? `LG_CS_ABORTED :
                               (errors_reg[done_pick] != {CW{1'b0}}) ? `LG_CS_ERRORS : `LG_CS_OK;
        end
    end

    assign ujob_done_valid  = done_valid_reg;
    assign ujob_done_job    = done_job_reg;
    assign ujob_done_status = done_status_reg;
    assign ujob_done_count  = done_count_reg;
    assign ujob_done_errors = done_errors_reg;

    // Per-context counts
    genvar g;

    generate
        for (g = 0; g < NCTX; g = g + 1) begin : g_ctx
            localparam [1:0] ID = g;

            wire       alloc_hit = alloc_valid && (free_pick == ID);
            wire       done_hit = done_take && (done_pick == ID);
            wire       row_hit = fe_row_valid && (fe_ctx == ID);
            wire       skip_hit = fe_skip_valid && (fe_ctx == ID);
            wire       new_rec_hit = rec_take && rec_new && (rec_ctx == ID);
            wire       applied_hit = applied_valid && (applied_ctx == ID);
            wire       written_hit = ue_done_valid && pend_valid && (pend_ctx == ID);
            wire [1:0] ended_add = {1'b0, skip_hit} + {1'b0, applied_hit} + {1'b0, written_hit};
            wire [1:0] out_add = {1'b0, row_hit} + {1'b0, new_rec_hit};
            wire [1:0] out_sub = {1'b0, applied_hit} + {1'b0, written_hit};

            always @(posedge clk) begin
                if (!rst_n) begin
                    active_reg[g]  <= 1'b0;
                    fe_done_reg[g] <= 1'b0;
                    aborted_reg[g] <= 1'b0;
                    out_reg[g]     <= {OUT_W{1'b0}};
                    ended_reg[g]   <= {CW{1'b0}};
                    errors_reg[g]  <= {CW{1'b0}};
                end else if (alloc_hit) begin
                    active_reg[g] <= 1'b1;
                    fe_done_reg[g] <= 1'b0;
                    aborted_reg[g] <= (abort_valid && abort_mask[alloc_job[JOB_W-1:1]]) ||
                        abort_active[alloc_job[JOB_W-1:1]];
                    out_reg[g] <= {OUT_W{1'b0}};
                    ended_reg[g] <= {CW{1'b0}};
                    errors_reg[g] <= {CW{1'b0}};
                end else begin
                    if (done_hit) begin
                        active_reg[g] <= 1'b0;
                    end
                    if (fe_end_valid && (fe_ctx == ID)) begin
                        fe_done_reg[g] <= 1'b1;
                    end
                    if (active_reg[g] && ((abort_valid && abort_mask[job_reg[g][JOB_W-1:1]]) ||
                            abort_active[job_reg[g][JOB_W-1:1]])) begin
                        aborted_reg[g] <= 1'b1;
                    end
                    out_reg[g]    <= out_reg[g] + {{(OUT_W - 2) {1'b0}}, out_add}
                                     - {{(OUT_W - 2) {1'b0}}, out_sub};
                    ended_reg[g] <= ended_reg[g] + {{(CW - 2) {1'b0}}, ended_add};
                    errors_reg[g] <= errors_reg[g] + {{(CW - 1) {1'b0}}, written_hit};
                end
            end

            always @(posedge clk) begin
                if (alloc_hit) begin
                    job_reg[g] <= alloc_job;
                end
            end
        end
    endgenerate

    // Queues with a context or a completion on its way
    reg [`LG_NUM_QUEUES-1:0] q_busy;

    always @(*) begin
        q_busy = {`LG_NUM_QUEUES{1'b0}};
        if (done_valid_reg) begin
            q_busy[done_job_reg[JOB_W-1:1]] = 1'b1;
        end
        for (c = 0; c < NCTX; c = c + 1) begin
            if (active_reg[c]) begin
                q_busy[job_reg[c][JOB_W-1:1]] = 1'b1;
            end
        end
    end

    assign ctx_q_busy  = q_busy;
    assign ctx_aborted = aborted_reg;

    wire unused_bits = |{pend_ready, ue_done_resp};

endmodule
