`include "lg_defines.vh"

// Command queues. We prefetch one descriptor per running queue, admit jobs
// into two job slots per queue, grant their bags to lg_index in weighted
// round robin and write a completion record when a job ends. This level
// holds the queue states and the abort hand-shake with lg_reconf, and the
// four blocks below it do the ring, admission, job and record work.
module lg_queue (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [`LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg,
    input  wire [           `LG_NUM_QUEUES-1:0] q_sq_reset,
    input  wire [           `LG_NUM_QUEUES-1:0] q_cq_reset,
    input  wire                                 q_cmd_valid,
    input  wire [              `LG_QUEUE_W-1:0] q_cmd_queue,
    input  wire [                 `LG_QC_W-1:0] q_cmd_op,
    output wire [  `LG_NUM_QUEUES*`LG_QS_W-1:0] q_state,
    output wire [        `LG_NUM_QUEUES*16-1:0] q_sq_head,
    output wire [        `LG_NUM_QUEUES*16-1:0] q_cq_tail,
    output wire [         `LG_NUM_QUEUES*8-1:0] q_err_cause,
    output wire [           `LG_NUM_QUEUES-1:0] q_quiet,
    output wire [             `LG_NUM_JOBS-1:0] q_job_busy,
    output wire [           `LG_NUM_QUEUES-1:0] q_comp_pulse,
    output wire                                 q_err_pulse,
    output wire                                 q_abort_pulse,
    output wire                                 adm_valid,
    output wire [              `LG_TABLE_W-1:0] adm_table,
    input  wire                                 adm_slot,
    input  wire                                 adm_defined,
    input  wire [                 `LG_TD_W-1:0] adm_desc,
    output wire                                 rel_valid,
    output wire [              `LG_TABLE_W-1:0] rel_table,
    output wire                                 rel_slot,
    output wire                                 abort_req_valid,
    output wire [              `LG_QUEUE_W-1:0] abort_req_queue,
    input  wire                                 abort_done_valid,
    input  wire [              `LG_QUEUE_W-1:0] abort_done_queue,
    output wire [           `LG_NUM_QUEUES-1:0] queue_q_busy,
    output wire                                 jctx_valid,
    output wire [                `LG_JOB_W-1:0] jctx_job,
    output wire [                 `LG_JI_W-1:0] jctx_info,
    output wire [             `LG_NUM_JOBS-1:0] job_valid,
    input  wire                                 trk_init_done,
    input  wire                                 fetch_init_done,
    input  wire                                 upd_present,
    output wire                                 bag_valid,
    input  wire                                 bag_ready,
    output wire [                `LG_JOB_W-1:0] bag_job,
    output wire [                `LG_BAG_W-1:0] bag_num,
    output wire [           `LG_NUM_QUEUES-1:0] q_frame_en,
    output wire                                 unstage_valid,
    output wire [              `LG_QUEUE_W-1:0] unstage_queue,
    input  wire                                 frm_valid,
    input  wire [                `LG_JOB_W-1:0] frm_job,
    input  wire                                 bag_done_valid,
    input  wire [                `LG_JOB_W-1:0] bag_done_job,
    input  wire                                 bag_done_err,
    output wire                                 cmp_valid,
    input  wire                                 cmp_ready,
    output wire [              `LG_QUEUE_W-1:0] cmp_queue,
    output wire [               `LG_ADDR_W-1:0] cmp_addr,
    output wire [                 `LG_CR_W-1:0] cmp_data,
    input  wire                                 cmp_done_valid,
    input  wire [              `LG_QUEUE_W-1:0] cmp_done_queue,
    input  wire [                          1:0] cmp_done_resp,
    output wire                                 ujob_valid,
    input  wire                                 ujob_ready,
    output wire [                `LG_JOB_W-1:0] ujob_job,
    input  wire                                 ujob_done_valid,
    input  wire [                `LG_JOB_W-1:0] ujob_done_job,
    input  wire [                          7:0] ujob_done_status,
    input  wire [          `LG_UPD_COUNT_W-1:0] ujob_done_count,
    input  wire [          `LG_UPD_COUNT_W-1:0] ujob_done_errors,
    output wire                                 sq_req_valid,
    input  wire                                 sq_req_ready,
    output wire [               `LG_ADDR_W-1:0] sq_req_addr,
    output wire [              `LG_BEATS_W-1:0] sq_req_beats,
    output wire [             `LG_SR_TAG_W-1:0] sq_req_tag,
    output wire [              `LG_QUEUE_W-1:0] sq_req_queue,
    input  wire                                 sr_valid,
    input  wire [          `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [             `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [               `LG_DATA_W-1:0] sr_data,
    input  wire [                          1:0] sr_resp,
    input  wire                                 sr_last
);

    localparam NQ = `LG_NUM_QUEUES;
    localparam DESC_W = `LG_JD_EPS + 32;

    wire                   init_done = trk_init_done && fetch_init_done;

    // Queue states
    reg  [   `LG_QS_W-1:0] state_reg                                    [0:NQ-1];
    reg  [            7:0] cause_reg                                    [0:NQ-1];
    reg  [         NQ-1:0] abort_pending_reg;
    reg  [         NQ-1:0] abort_wrap_reg;
    reg                    abort_pulse_reg;
    reg  [         NQ-1:0] unstage_pending_reg;
    reg                    unstage_valid_reg;
    reg  [`LG_QUEUE_W-1:0] unstage_queue_reg;
    reg                    abort_req_valid_reg;
    reg  [`LG_QUEUE_W-1:0] abort_req_queue_reg;
    reg                    err_pulse_reg;

    wire [         NQ-1:0] running;
    wire [         NQ-1:0] paused;
    wire [         NQ-1:0] in_abort;
    wire [         NQ-1:0] frame_en;
    wire [         NQ-1:0] fetch_en;
    wire [         NQ-1:0] keep_en;
    wire [         NQ-1:0] desc_err;
    wire [         NQ-1:0] write_err;
    wire [         NQ-1:0] offer_busy;
    wire [         NQ-1:0] update_offered;
    wire [         NQ-1:0] queue_quiet;
    wire [         NQ-1:0] cq_room;
    wire [         NQ-1:0] cq_settled;
    wire [         NQ-1:0] desc_valid;
    wire [         NQ-1:0] desc_fence;
    wire [       NQ*4-1:0] weight;

    wire                   admit_busy;
    wire [`LG_QUEUE_W-1:0] admit_queue;

    genvar q;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_status
            wire [`LG_QS_W-1:0] state = state_reg[q];

            assign running[q] = (state == `LG_QS_RUNNING);
            assign paused[q] = (state == `LG_QS_PAUSED);
            assign in_abort[q] = (state == `LG_QS_ABORTING);
            assign frame_en[q] = (state == `LG_QS_RUNNING) || (state == `LG_QS_DRAINING)
                                 || (state == `LG_QS_ERROR);
            assign fetch_en[q] = running[q] && init_done;
            assign keep_en[q]  = (state == `LG_QS_RUNNING) || (state == `LG_QS_PAUSED)
                                 || (state == `LG_QS_DRAINING) || (state == `LG_QS_ABORTING);
            assign weight[q*4+:4] = q_cfg[q*`LG_QCFG_W+`LG_QCFG_WEIGHT+:4];

            assign q_state[q*`LG_QS_W+:`LG_QS_W] = state;
            assign q_err_cause[q*8+:8] = cause_reg[q];
        end
    endgenerate

    assign q_frame_en  = frame_en;
    assign q_quiet     = queue_quiet;
    assign q_job_busy  = job_valid;
    assign q_err_pulse = err_pulse_reg;

    // State transitions
    wire [NQ-1:0] raise_err;
    wire [NQ-1:0] abort_finish;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_state
            wire [`LG_QS_W-1:0] state = state_reg[q];
            wire command = q_cmd_valid && (q_cmd_queue == q);
            wire aborting = (state == `LG_QS_ABORTING) || (state == `LG_QS_ABORTED);
            wire fetch_fail = desc_err[q] && ((state == `LG_QS_RUNNING) || (state == `LG_QS_PAUSED)
                                              || (state == `LG_QS_DRAINING));
            wire idle_jobs = !job_valid[2*q] && !job_valid[2*q+1];

            // An admission already past its check when DRAIN is taken still
            // fills a slot, so the queue turns IDLE only once it has ended
            wire drain_end = (state == `LG_QS_DRAINING) && idle_jobs
                             && !(admit_busy && (admit_queue == q));
            wire do_abort = command && (q_cmd_op == `LG_QC_ABORT) && !aborting && (state != `LG_QS_IDLE);
            wire do_resume = command && (q_cmd_op == `LG_QC_RESUME) && (state != `LG_QS_RUNNING)
                             && (state != `LG_QS_ABORTING);
            wire do_pause = command && (q_cmd_op == `LG_QC_PAUSE) && (state == `LG_QS_RUNNING);
            wire do_drain = command && (q_cmd_op == `LG_QC_DRAIN)
                            && ((state == `LG_QS_RUNNING) || (state == `LG_QS_PAUSED));
            wire abort_units = abort_done_valid && (abort_done_queue == q) && (state == `LG_QS_ABORTING);

            // The units hold nothing of the queue once lg_reconf reports the
            // abort done. The queue shows ABORTED only after the ABORTED
            // completion records have their responses and both job slots are
            // free, so that firmware finds every record written.
            wire abort_end = abort_wrap_reg[q] && idle_jobs && (state == `LG_QS_ABORTING);

            assign raise_err[q]    = fetch_fail || write_err[q];
            assign abort_finish[q] = abort_end;

            always @(posedge clk) begin
                if (!rst_n) begin
                    state_reg[q]           <= `LG_QS_IDLE;
                    cause_reg[q]           <= `LG_QE_NONE;
                    abort_pending_reg[q]   <= 1'b0;
                    abort_wrap_reg[q]      <= 1'b0;
                    unstage_pending_reg[q] <= 1'b0;
                end else begin
                    // An abort command beats an error in the same cycle
                    if (do_abort) begin
                        state_reg[q] <= `LG_QS_ABORTING;
                    end else if (fetch_fail || (write_err[q] && !aborting)) begin
                        state_reg[q] <= `LG_QS_ERROR;
                    end else if (do_resume) begin
                        state_reg[q] <= `LG_QS_RUNNING;
                    end else if (do_pause) begin
                        state_reg[q] <= `LG_QS_PAUSED;
                    end else if (do_drain) begin
                        state_reg[q] <= `LG_QS_DRAINING;
                    end else if (abort_end) begin
                        state_reg[q] <= `LG_QS_ABORTED;
                    end else if (drain_end) begin
                        state_reg[q] <= `LG_QS_IDLE;
                    end

                    if (fetch_fail) begin
                        cause_reg[q] <= `LG_QE_DESC_READ;
                    end else if (write_err[q]) begin
                        cause_reg[q] <= `LG_QE_CMPL_WRITE;
                    end else if (do_resume) begin
                        cause_reg[q] <= `LG_QE_NONE;
                    end

                    if (do_abort) begin
                        abort_pending_reg[q] <= 1'b1;
                    end else if (abort_req_valid_reg && (abort_req_queue_reg == q)) begin
                        abort_pending_reg[q] <= 1'b0;
                    end

                    if (abort_end || do_abort) begin
                        abort_wrap_reg[q] <= 1'b0;
                    end else if (abort_units) begin
                        abort_wrap_reg[q] <= 1'b1;
                    end

                    if (do_pause) begin
                        unstage_pending_reg[q] <= 1'b1;
                    end else if (!paused[q] || (unstage_valid_reg && (unstage_queue_reg == q))) begin
                        unstage_pending_reg[q] <= 1'b0;
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            err_pulse_reg   <= 1'b0;
            abort_pulse_reg <= 1'b0;
        end else begin
            err_pulse_reg   <= |raise_err;
            abort_pulse_reg <= |abort_finish;
        end
    end

    assign q_abort_pulse = abort_pulse_reg;

    // Abort request, held back while an admission or an offered bag of the
    // queue is still in the handshake, so that the abort broadcast sees every
    // bag the queue has handed out. An offered update job does not hold it
    // back, because lg_update may be full for a long time. The job stays on
    // offer and keeps the queue busy, so the abort cannot finish before
    // lg_update has taken and cancelled it.
    wire [NQ-1:0] abort_ready;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_abort
            assign abort_ready[q] = abort_pending_reg[q] && !offer_busy[q]
                                    && !(admit_busy && (admit_queue == q))
                                    && !(abort_req_valid_reg && (abort_req_queue_reg == q));
        end
    endgenerate

    reg     [`LG_QUEUE_W-1:0] abort_pick;

    integer                   i;

    always @(*) begin
        abort_pick = {`LG_QUEUE_W{1'b0}};
        for (i = NQ - 1; i >= 0; i = i - 1) begin
            if (abort_ready[i]) begin
                abort_pick = i[`LG_QUEUE_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            abort_req_valid_reg <= 1'b0;
        end else begin
            abort_req_valid_reg <= |abort_ready;
        end
    end

    always @(posedge clk) begin
        abort_req_queue_reg <= abort_pick;
    end

    assign abort_req_valid = abort_req_valid_reg;
    assign abort_req_queue = abort_req_queue_reg;
    assign queue_q_busy    = update_offered;

    // Give-back of a paused queue's staged bags. The bags that lg_index has
    // staged and not framed are dropped there and granted again after
    // RESUME, so a paused queue never holds staging entries. The request
    // waits until no bag of the queue is in the offer register, and it is
    // void if the queue has left PAUSED by the cycle it is sent.
    wire [NQ-1:0] unstage_ready = unstage_pending_reg & paused & ~offer_busy
                                  & ~({{(NQ - 1) {1'b0}}, unstage_valid_reg} << unstage_queue_reg);
    reg [`LG_QUEUE_W-1:0] unstage_pick;

    always @(*) begin
        unstage_pick = {`LG_QUEUE_W{1'b0}};
        for (i = NQ - 1; i >= 0; i = i - 1) begin
            if (unstage_ready[i]) begin
                unstage_pick = i[`LG_QUEUE_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            unstage_valid_reg <= 1'b0;
            unstage_queue_reg <= {`LG_QUEUE_W{1'b0}};
        end else begin
            unstage_valid_reg <= |unstage_ready;
            unstage_queue_reg <= unstage_pick;
        end
    end

    assign unstage_valid = unstage_valid_reg && paused[unstage_queue_reg];
    assign unstage_queue = unstage_queue_reg;

    // The descriptor read's tag is its queue
    assign sq_req_queue  = sq_req_tag[`LG_QUEUE_W-1:0];

    // Ring heads and descriptor prefetch
    wire                   desc_rd_en;
    wire [`LG_QUEUE_W-1:0] desc_rd_queue;
    wire [     DESC_W-1:0] desc_rd_data;
    wire                   consume_valid;
    wire [`LG_QUEUE_W-1:0] consume_queue;

    lg_queue_fetch #(
        .DESC_W(DESC_W)
    ) u_fetch (
        .clk          (clk),
        .rst_n        (rst_n),
        .q_cfg        (q_cfg),
        .q_sq_reset   (q_sq_reset),
        .fetch_en     (fetch_en),
        .keep_en      (keep_en),
        .consume_valid(consume_valid),
        .consume_queue(consume_queue),
        .rd_en        (desc_rd_en),
        .rd_queue     (desc_rd_queue),
        .rd_desc      (desc_rd_data),
        .desc_valid   (desc_valid),
        .desc_fence   (desc_fence),
        .desc_err     (desc_err),
        .sq_head      (q_sq_head),
        .sq_req_valid (sq_req_valid),
        .sq_req_ready (sq_req_ready),
        .sq_req_addr  (sq_req_addr),
        .sq_req_beats (sq_req_beats),
        .sq_req_tag   (sq_req_tag),
        .sr_valid     (sr_valid),
        .sr_client    (sr_client),
        .sr_tag       (sr_tag),
        .sr_data      (sr_data),
        .sr_resp      (sr_resp),
        .sr_last      (sr_last)
    );

    // Admission
    wire                   job_wr_valid;
    wire [  `LG_JOB_W-1:0] job_wr_job;
    wire [   `LG_JI_W-1:0] job_wr_info;
    wire                   rel_req_valid;
    wire                   rel_req_ready;
    wire [`LG_TABLE_W-1:0] rel_req_table;
    wire                   rel_req_slot;
    wire                   rej_valid;
    wire                   rej_ready;
    wire [`LG_QUEUE_W-1:0] rej_queue;
    wire [           31:0] rej_tag;
    wire [            7:0] rej_cause;
    wire [            7:0] rej_table;

    lg_queue_admit #(
        .DESC_W(DESC_W)
    ) u_admit (
        .clk          (clk),
        .rst_n        (rst_n),
        .q_running    (running),
        .init_done    (init_done),
        .upd_present  (upd_present),
        .desc_valid   (desc_valid),
        .desc_fence   (desc_fence),
        .cq_room      (cq_room),
        .cq_settled   (cq_settled),
        .job_valid    (job_valid),
        .rd_en        (desc_rd_en),
        .rd_queue     (desc_rd_queue),
        .rd_desc      (desc_rd_data),
        .consume_valid(consume_valid),
        .consume_queue(consume_queue),
        .busy         (admit_busy),
        .busy_queue   (admit_queue),
        .adm_valid    (adm_valid),
        .adm_table    (adm_table),
        .adm_slot     (adm_slot),
        .adm_defined  (adm_defined),
        .adm_desc     (adm_desc),
        .job_wr_valid (job_wr_valid),
        .job_wr_job   (job_wr_job),
        .job_wr_info  (job_wr_info),
        .rel_req_valid(rel_req_valid),
        .rel_req_ready(rel_req_ready),
        .rel_req_table(rel_req_table),
        .rel_req_slot (rel_req_slot),
        .rej_valid    (rej_valid),
        .rej_ready    (rej_ready),
        .rej_queue    (rej_queue),
        .rej_tag      (rej_tag),
        .rej_cause    (rej_cause),
        .rej_table    (rej_table)
    );

    // Every unit stores its slice of the record on the edge where the slot
    // turns valid here
    assign jctx_valid = job_wr_valid;
    assign jctx_job   = job_wr_job;
    assign jctx_info  = job_wr_info;

    // Fields that lg_queue keeps for itself
    wire                       job_wr_op = job_wr_info[`LG_JI_OP];
    wire [      `LG_BAG_W-1:0] job_wr_bags = job_wr_info[`LG_JI_BAGS+:`LG_BAG_W];
    wire [               31:0] job_wr_tag = job_wr_info[`LG_JI_TAG+:32];
    wire [      `LG_GEN_W-1:0] job_wr_gen = job_wr_info[`LG_JI_GEN+:`LG_GEN_W];
    wire [    `LG_TABLE_W-1:0] job_wr_table = job_wr_info[`LG_JI_TABLE+:`LG_TABLE_W];
    wire                       job_wr_gen_slot = job_wr_info[`LG_JI_GEN_SLOT];

    // Job slots
    wire                       rec_take_valid;
    wire [      `LG_JOB_W-1:0] rec_take_job;
    wire                       free_valid;
    wire [      `LG_JOB_W-1:0] free_job;
    wire [   `LG_NUM_JOBS-1:0] rec_want;
    wire [ `LG_NUM_JOBS*8-1:0] rec_status;
    wire [`LG_NUM_JOBS*32-1:0] rec_bags;
    wire [`LG_NUM_JOBS*32-1:0] rec_err_bags;

    lg_queue_jobs u_jobs (
        .clk             (clk),
        .rst_n           (rst_n),
        .wr_valid        (job_wr_valid),
        .wr_job          (job_wr_job),
        .wr_op           (job_wr_op),
        .wr_bags         (job_wr_bags),
        .frame_en        (frame_en),
        .weight          (weight),
        .abort_mark_valid(abort_req_valid_reg),
        .abort_mark_queue(abort_req_queue_reg),
        .abort_done_valid(abort_done_valid),
        .abort_done_queue(abort_done_queue),
        .offer_cancel    (abort_pending_reg),
        .unstage_valid   (unstage_valid),
        .unstage_queue   (unstage_queue),
        .rec_take_valid  (rec_take_valid),
        .rec_take_job    (rec_take_job),
        .free_valid      (free_valid),
        .free_job        (free_job),
        .job_valid       (job_valid),
        .rec_want        (rec_want),
        .rec_status      (rec_status),
        .rec_bags        (rec_bags),
        .rec_err_bags    (rec_err_bags),
        .offer_busy      (offer_busy),
        .update_offered  (update_offered),
        .queue_quiet     (queue_quiet),
        .bag_valid       (bag_valid),
        .bag_ready       (bag_ready),
        .bag_job         (bag_job),
        .bag_num         (bag_num),
        .frm_valid       (frm_valid),
        .frm_job         (frm_job),
        .bag_done_valid  (bag_done_valid),
        .bag_done_job    (bag_done_job),
        .bag_done_err    (bag_done_err),
        .ujob_valid      (ujob_valid),
        .ujob_ready      (ujob_ready),
        .ujob_job        (ujob_job),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job   (ujob_done_job),
        .ujob_done_status(ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors(ujob_done_errors)
    );

    // Completion records
    lg_queue_cmpl u_cmpl (
        .clk           (clk),
        .rst_n         (rst_n),
        .q_cfg         (q_cfg),
        .q_cq_reset    (q_cq_reset),
        .q_aborting    (in_abort),
        .reserve_valid (consume_valid),
        .reserve_queue (consume_queue),
        .cq_room       (cq_room),
        .cq_settled    (cq_settled),
        .cq_tail       (q_cq_tail),
        .job_valid     (job_valid),
        .wr_valid      (job_wr_valid),
        .wr_job        (job_wr_job),
        .wr_tag        (job_wr_tag),
        .wr_gen        (job_wr_gen),
        .wr_table      (job_wr_table),
        .wr_gen_slot   (job_wr_gen_slot),
        .rec_want      (rec_want),
        .rec_status    (rec_status),
        .rec_bags      (rec_bags),
        .rec_err_bags  (rec_err_bags),
        .rec_take_valid(rec_take_valid),
        .rec_take_job  (rec_take_job),
        .rej_valid     (rej_valid),
        .rej_ready     (rej_ready),
        .rej_queue     (rej_queue),
        .rej_tag       (rej_tag),
        .rej_cause     (rej_cause),
        .rej_table     (rej_table),
        .rel_req_valid (rel_req_valid),
        .rel_req_ready (rel_req_ready),
        .rel_req_table (rel_req_table),
        .rel_req_slot  (rel_req_slot),
        .rel_valid     (rel_valid),
        .rel_table     (rel_table),
        .rel_slot      (rel_slot),
        .free_valid    (free_valid),
        .free_job      (free_job),
        .comp_pulse    (q_comp_pulse),
        .write_err     (write_err),
        .cmp_valid     (cmp_valid),
        .cmp_ready     (cmp_ready),
        .cmp_queue     (cmp_queue),
        .cmp_addr      (cmp_addr),
        .cmp_data      (cmp_data),
        .cmp_done_valid(cmp_done_valid),
        .cmp_done_queue(cmp_done_queue),
        .cmp_done_resp (cmp_done_resp)
    );

endmodule
