`include "lg_defines.vh"

// The 32 job slots and their bag accounting. A GATHER job offers its bags in
// order through a weighted round robin over the queues, the older job of a
// queue first, and counts them back as they finish. An UPDATE job is handed
// to the update unit instead. A job asks for its completion record once all
// of its bags are done, its update has finished or its queue's abort is done.
module lg_queue_jobs (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wr_valid,
    input  wire [       `LG_JOB_W-1:0] wr_job,
    input  wire                        wr_op,
    input  wire [       `LG_BAG_W-1:0] wr_bags,
    input  wire [  `LG_NUM_QUEUES-1:0] frame_en,
    input  wire [`LG_NUM_QUEUES*4-1:0] weight,
    input  wire                        abort_mark_valid,
    input  wire [     `LG_QUEUE_W-1:0] abort_mark_queue,
    input  wire                        abort_done_valid,
    input  wire [     `LG_QUEUE_W-1:0] abort_done_queue,
    input  wire [  `LG_NUM_QUEUES-1:0] offer_cancel,
    input  wire                        unstage_valid,
    input  wire [     `LG_QUEUE_W-1:0] unstage_queue,
    input  wire                        rec_take_valid,
    input  wire [       `LG_JOB_W-1:0] rec_take_job,
    input  wire                        free_valid,
    input  wire [       `LG_JOB_W-1:0] free_job,
    output wire [    `LG_NUM_JOBS-1:0] job_valid,
    output wire [    `LG_NUM_JOBS-1:0] rec_want,
    output wire [  `LG_NUM_JOBS*8-1:0] rec_status,
    output wire [ `LG_NUM_JOBS*32-1:0] rec_bags,
    output wire [ `LG_NUM_JOBS*32-1:0] rec_err_bags,
    output wire [  `LG_NUM_QUEUES-1:0] offer_busy,
    output wire [  `LG_NUM_QUEUES-1:0] update_offered,
    output wire [  `LG_NUM_QUEUES-1:0] queue_quiet,
    output wire                        bag_valid,
    input  wire                        bag_ready,
    output wire [       `LG_JOB_W-1:0] bag_job,
    output wire [       `LG_BAG_W-1:0] bag_num,
    input  wire                        frm_valid,
    input  wire [       `LG_JOB_W-1:0] frm_job,
    input  wire                        bag_done_valid,
    input  wire [       `LG_JOB_W-1:0] bag_done_job,
    input  wire                        bag_done_err,
    output wire                        ujob_valid,
    input  wire                        ujob_ready,
    output wire [       `LG_JOB_W-1:0] ujob_job,
    input  wire                        ujob_done_valid,
    input  wire [       `LG_JOB_W-1:0] ujob_done_job,
    input  wire [                 7:0] ujob_done_status,
    input  wire [ `LG_UPD_COUNT_W-1:0] ujob_done_count,
    input  wire [ `LG_UPD_COUNT_W-1:0] ujob_done_errors
);

    localparam NQ = `LG_NUM_QUEUES;
    localparam NJ = `LG_NUM_JOBS;
    localparam INFLIGHT_W = 16;
    localparam STAGED_W = 4;
    localparam [STAGED_W-1:0] STAGE_CAP = `LG_STAGE_PER_QUEUE;

    // Slot records and counters
    reg  [         NJ-1:0] op_reg;
    reg  [         NJ-1:0] valid_reg;
    reg  [         NJ-1:0] more_reg;
    reg  [         NJ-1:0] want_reg;
    reg  [         NJ-1:0] closed_reg;
    reg  [         NJ-1:0] aborted_reg;
    reg  [         NJ-1:0] update_wait_reg;
    reg  [         NJ-1:0] update_run_reg;
    reg  [            7:0] update_status_reg[0:NJ-1];
    reg  [  `LG_BAG_W-1:0] next_bag_reg     [0:NJ-1];
    reg  [  `LG_BAG_W-1:0] last_bag_reg     [0:NJ-1];
    reg  [  `LG_BAG_W-1:0] done_bags_reg    [0:NJ-1];
    reg  [  `LG_BAG_W-1:0] err_bags_reg     [0:NJ-1];
    reg  [ INFLIGHT_W-1:0] inflight_reg     [0:NJ-1];
    reg  [         NQ-1:0] older_reg;
    reg  [         NQ-1:0] last_grant_reg;
    wire [NQ*STAGED_W-1:0] staged_count;

    // Offer registers
    reg                    bag_valid_reg;
    reg  [  `LG_JOB_W-1:0] bag_job_reg;
    reg  [  `LG_BAG_W-1:0] bag_num_reg;
    reg                    ujob_valid_reg;
    reg  [  `LG_JOB_W-1:0] ujob_job_reg;

    wire [         NJ-1:0] candidate;
    wire [         NJ-1:0] update_candidate;
    wire [         NQ-1:0] queue_request;
    wire [         NQ-1:0] stage_room;

    genvar j;
    genvar q;

    generate
        for (j = 0; j < NJ; j = j + 1) begin : g_view
            assign candidate[j]        = valid_reg[j] && (op_reg[j] == `LG_OP_GATHER)
                                         && more_reg[j] && !closed_reg[j];
            assign update_candidate[j] = update_wait_reg[j] && frame_en[j/2];
            assign rec_err_bags[j*32+:32] = err_bags_reg[j];
            assign rec_bags[j*32+:32] = done_bags_reg[j];
            assign rec_status[j*8+:8] = aborted_reg[j] ?
                `LG_CS_ABORTED
                : (op_reg[j] == `LG_OP_UPDATE) ?
                    update_status_reg[j] : (err_bags_reg[j] != {`LG_BAG_W{1'b0}}) ?
                `LG_CS_ERRORS
                : `LG_CS_OK;
        end

        for (q = 0; q < NQ; q = q + 1) begin : g_queue
            assign queue_request[q] = frame_en[q] && (candidate[2*q] || candidate[2*q+1]);
            assign queue_quiet[q]   = (inflight_reg[2*q] == {INFLIGHT_W{1'b0}})
                                      && (inflight_reg[2*q+1] == {INFLIGHT_W{1'b0}});
            assign offer_busy[q] = bag_valid_reg && (bag_job_reg[`LG_JOB_W-1:1] == q);
            assign update_offered[q] = ujob_valid_reg && (ujob_job_reg[`LG_JOB_W-1:1] == q);
        end
    endgenerate

    assign job_valid = valid_reg;
    assign rec_want  = want_reg;

    // Bag grant
    wire [NQ-1:0] wrr_grant;
    wire [`LG_QUEUE_W-1:0] wrr_index;
    wire wrr_valid;
    wire offer_load = wrr_valid && (!bag_valid_reg || bag_ready) && stage_room[wrr_index];

    lg_wrr_arb #(
        .N       (NQ),
        .IDX_W   (`LG_QUEUE_W),
        .WEIGHT_W(4)
    ) u_wrr (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (queue_request),
        .weight     (weight),
        .advance    (offer_load),
        .grant      (wrr_grant),
        .grant_index(wrr_index),
        .grant_valid(wrr_valid)
    );

    wire older_bit = older_reg[wrr_index];
    wire grant_bit = candidate[{wrr_index, older_bit}] ? older_bit : !older_bit;
    wire [`LG_JOB_W-1:0] grant_job = {wrr_index, grant_bit};

    // A bag of a queue whose abort is pending is withdrawn if lg_index has
    // not taken it, so that the abort never waits for a staging entry. Its
    // job ends ABORTED and never frames it.
    wire offer_withdraw = bag_valid_reg && !bag_ready && offer_cancel[bag_job_reg[`LG_JOB_W-1:1]];

    always @(posedge clk) begin
        if (!rst_n) begin
            bag_valid_reg <= 1'b0;
        end else if (offer_load) begin
            bag_valid_reg <= 1'b1;
        end else if (bag_ready || offer_withdraw) begin
            bag_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (offer_load) begin
            bag_job_reg <= grant_job;
            bag_num_reg <= next_bag_reg[grant_job];
        end
    end

    assign bag_valid = bag_valid_reg;
    assign bag_job   = bag_job_reg;
    assign bag_num   = bag_num_reg;

    // Bags staged per queue. lg_index stages at most STAGE_CAP bags of one
    // queue, and an offer must never wait on that limit because the offer
    // holds the port and the queue may be paused with its bags staged. A
    // queue at the limit keeps its turn in the round robin instead, so the
    // weights still set the shares of bag starts, and gives it up when its
    // framing stops. We count a bag from its grant until its frame message,
    // and clear the count when the queue's abort is done, which lg_reconf
    // reports only after lg_index has dropped every staged bag of the queue.
    wire                   bag_take = bag_valid_reg && bag_ready;
    wire [`LG_QUEUE_W-1:0] take_queue = bag_job_reg[`LG_JOB_W-1:1];
    wire [`LG_QUEUE_W-1:0] frame_queue = frm_job[`LG_JOB_W-1:1];

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_staged
            reg [STAGED_W-1:0] staged_reg;
            wire staged_up = bag_take && (take_queue == q);
            wire staged_down = frm_valid && (frame_queue == q) && (staged_reg != {STAGED_W{1'b0}});
            wire offered = bag_valid_reg && (take_queue == q);

            always @(posedge clk) begin
                if (!rst_n) begin
                    staged_reg <= {STAGED_W{1'b0}};
                end else if ((abort_done_valid && (abort_done_queue == q)) || (unstage_valid && (unstage_queue == q))) begin
                    staged_reg <= {STAGED_W{1'b0}};
                end else if (staged_up && !staged_down) begin
                    staged_reg <= staged_reg + 1'b1;
                end else if (staged_down && !staged_up) begin
                    staged_reg <= staged_reg - 1'b1;
                end
            end

            assign stage_room[q] = (staged_reg + {{(STAGED_W - 1) {1'b0}}, offered}) < STAGE_CAP;
            assign staged_count[q*STAGED_W+:STAGED_W] = staged_reg;
        end
    endgenerate

    // Update hand-off
    wire [       NJ-1:0] update_grant;
    wire [`LG_JOB_W-1:0] update_index;
    wire                 update_any;
    // An offered job stays until lg_update takes it, even once its queue is
    // aborting. lg_update then cancels it, and the abort waits for the take.
    wire                 update_load = update_any && (!ujob_valid_reg || ujob_ready);

    lg_rr_arb #(
        .N    (NJ),
        .IDX_W(`LG_JOB_W)
    ) u_update_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (update_candidate),
        .advance    (update_load),
        .grant      (update_grant),
        .grant_index(update_index),
        .grant_valid(update_any)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            ujob_valid_reg <= 1'b0;
        end else if (update_load) begin
            ujob_valid_reg <= 1'b1;
        end else if (ujob_ready) begin
            ujob_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (update_load) begin
            ujob_job_reg <= update_index;
        end
    end

    assign ujob_valid = ujob_valid_reg;
    assign ujob_job   = ujob_job_reg;

    // Age order within a queue, and the job slot of each queue's last grant
    always @(posedge clk) begin
        if (!rst_n) begin
            older_reg      <= {NQ{1'b0}};
            last_grant_reg <= {NQ{1'b0}};
        end else begin
            if (wr_valid) begin
                older_reg[wr_job[`LG_JOB_W-1:1]] <= valid_reg[{wr_job[`LG_JOB_W-1:1], !wr_job[0]}]
                                                    ? !wr_job[0] : wr_job[0];
            end
            if (offer_load) begin
                last_grant_reg[wrr_index] <= grant_bit;
            end
        end
    end

    // Per-slot state
    wire wr_update = (wr_op == `LG_OP_UPDATE);

    generate
        for (j = 0; j < NJ; j = j + 1) begin : g_slot
            localparam [`LG_JOB_W-1:0] JOB_ID = j;
            localparam [`LG_QUEUE_W-1:0] QUEUE_ID = JOB_ID[`LG_JOB_W-1:1];

            wire wr_hit = wr_valid && (wr_job == JOB_ID);
            wire free_hit = free_valid && (free_job == JOB_ID);
            wire grant_hit = offer_load && (grant_job == JOB_ID);
            wire frame_hit = frm_valid && (frm_job == JOB_ID);
            wire done_hit = bag_done_valid && (bag_done_job == JOB_ID);
            wire update_load_hit = update_load && (update_index == JOB_ID);
            wire update_done_hit = ujob_done_valid && (ujob_done_job == JOB_ID) && update_run_reg[j];
            wire mark_hit = abort_mark_valid && (abort_mark_queue == QUEUE_ID) && valid_reg[j];
            wire abort_hit = abort_done_valid && (abort_done_queue == QUEUE_ID) && valid_reg[j];
            wire take_hit = rec_take_valid && (rec_take_job == JOB_ID);

            // Give-back of staged bags. They are the queue's last grants, so
            // they come off the job granted last first, and the rest off the
            // other job of the queue.
            localparam [`LG_JOB_W-1:0] PARTNER_ID = {JOB_ID[`LG_JOB_W-1:1], !JOB_ID[0]};
            wire unstage_hit = unstage_valid && (unstage_queue == QUEUE_ID);
            wire [STAGED_W-1:0] give_back = staged_count[QUEUE_ID*STAGED_W+:STAGED_W];
            wire [`LG_BAG_W-1:0] give_back_wide = {{(`LG_BAG_W - STAGED_W) {1'b0}}, give_back};
            wire granted_last = (last_grant_reg[QUEUE_ID] == JOB_ID[0]);
            wire [`LG_BAG_W-1:0] partner_next = next_bag_reg[PARTNER_ID];
            wire partner_short = (partner_next < give_back_wide);
            wire [`LG_BAG_W-1:0] rewind = granted_last ?
                ((give_back_wide < next_bag_reg[j]) ? give_back_wide : next_bag_reg[j])
                : (partner_short ? (give_back_wide - partner_next) : {`LG_BAG_W{1'b0}});
            wire rewind_hit = unstage_hit && (rewind != {`LG_BAG_W{1'b0}});

            // A job still open when its queue's abort is requested stops
            // there and reports ABORTED once the abort is done, even if its
            // last bags end with their abort records in between.
            wire last_grant = (next_bag_reg[j] == last_bag_reg[j]);
            wire last_done = (done_bags_reg[j] == last_bag_reg[j]);
            wire stopping = aborted_reg[j] || (mark_hit && !closed_reg[j]);
            wire finish_bags = done_hit && last_done && !closed_reg[j] && !stopping;
            wire finish_update = update_done_hit && !closed_reg[j] && !stopping;
            wire finish_abort = abort_hit && !closed_reg[j];

            always @(posedge clk) begin
                if (!rst_n) begin
                    valid_reg[j]       <= 1'b0;
                    more_reg[j]        <= 1'b0;
                    want_reg[j]        <= 1'b0;
                    closed_reg[j]      <= 1'b0;
                    aborted_reg[j]     <= 1'b0;
                    update_wait_reg[j] <= 1'b0;
                    update_run_reg[j]  <= 1'b0;
                    inflight_reg[j]    <= {INFLIGHT_W{1'b0}};
                end else if (wr_hit) begin
                    valid_reg[j]       <= 1'b1;
                    more_reg[j]        <= !wr_update && (wr_bags != {`LG_BAG_W{1'b0}});
                    want_reg[j]        <= !wr_update && (wr_bags == {`LG_BAG_W{1'b0}});
                    closed_reg[j]      <= !wr_update && (wr_bags == {`LG_BAG_W{1'b0}});
                    aborted_reg[j]     <= 1'b0;
                    update_wait_reg[j] <= wr_update;
                    update_run_reg[j]  <= 1'b0;
                    inflight_reg[j]    <= {INFLIGHT_W{1'b0}};
                end else if (free_hit) begin
                    valid_reg[j]       <= 1'b0;
                    more_reg[j]        <= 1'b0;
                    want_reg[j]        <= 1'b0;
                    closed_reg[j]      <= 1'b0;
                    aborted_reg[j]     <= 1'b0;
                    update_wait_reg[j] <= 1'b0;
                    update_run_reg[j]  <= 1'b0;
                end else begin
                    // Bags
                    if (grant_hit && last_grant) begin
                        more_reg[j] <= 1'b0;
                    end
                    if (rewind_hit && !aborted_reg[j] && !closed_reg[j]) begin
                        more_reg[j] <= 1'b1;
                    end
                    // Bags started in a lane and not yet ended; staged bags
                    // do not count, so a paused queue turns quiet
                    if (frame_hit && !done_hit) begin
                        inflight_reg[j] <= inflight_reg[j] + 1'b1;
                    end else if (done_hit && !frame_hit) begin
                        inflight_reg[j] <= inflight_reg[j] - 1'b1;
                    end

                    // Update job
                    if (update_load_hit) begin
                        update_wait_reg[j] <= 1'b0;
                        update_run_reg[j]  <= 1'b1;
                    end
                    if (update_done_hit) begin
                        update_run_reg[j] <= 1'b0;
                    end

                    // Record request
                    if (finish_bags || finish_update || finish_abort) begin
                        want_reg[j]   <= 1'b1;
                        closed_reg[j] <= 1'b1;
                    end else if (take_hit) begin
                        want_reg[j] <= 1'b0;
                    end

                    // Abort
                    if ((mark_hit || abort_hit) && !closed_reg[j]) begin
                        aborted_reg[j]     <= 1'b1;
                        more_reg[j]        <= 1'b0;
                        update_wait_reg[j] <= 1'b0;
                    end
                    if (finish_abort) begin
                        update_run_reg[j] <= 1'b0;
                    end
                end
            end

            always @(posedge clk) begin
                if (wr_hit) begin
                    op_reg[j]            <= wr_op;
                    next_bag_reg[j]      <= {`LG_BAG_W{1'b0}};
                    last_bag_reg[j]      <= wr_bags - 1'b1;
                    done_bags_reg[j]     <= {`LG_BAG_W{1'b0}};
                    err_bags_reg[j]      <= {`LG_BAG_W{1'b0}};
                    update_status_reg[j] <= `LG_CS_OK;
                end else begin
                    if (rewind_hit) begin
                        next_bag_reg[j] <= next_bag_reg[j] - rewind;
                    end else if (grant_hit) begin
                        next_bag_reg[j] <= next_bag_reg[j] + 1'b1;
                    end
                    if (done_hit) begin
                        done_bags_reg[j] <= done_bags_reg[j] + 1'b1;
                        if (bag_done_err) begin
                            err_bags_reg[j] <= err_bags_reg[j] + 1'b1;
                        end
                    end
                    // The update unit reports its counts for an aborted job
                    // as well, ahead of the abort's end
                    if (update_done_hit) begin
                        update_status_reg[j] <= ujob_done_status;
                        done_bags_reg[j]     <= ujob_done_count;
                        err_bags_reg[j]      <= ujob_done_errors;
                    end
                end
            end
        end
    endgenerate

    wire unused_bits = |{wrr_grant, update_grant};

endmodule
