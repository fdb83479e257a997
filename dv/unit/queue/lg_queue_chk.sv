// Bound assertions for lg_queue
`include "lg_defines.vh"

module lg_queue_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic [`LG_NUM_QUEUES*`LG_QS_W-1:0] q_state,
    input logic [         `LG_NUM_QUEUES-1:0] q_frame_en,
    input logic                               adm_valid,
    input logic                               rel_valid,
    input logic [            `LG_TABLE_W-1:0] rel_table,
    input logic                               rel_slot,
    input logic                               abort_req_valid,
    input logic [            `LG_QUEUE_W-1:0] abort_req_queue,
    input logic                               jctx_valid,
    input logic [              `LG_JOB_W-1:0] jctx_job,
    input logic [               `LG_JI_W-1:0] jctx_info,
    input logic [           `LG_NUM_JOBS-1:0] job_valid,
    input logic                               bag_valid,
    input logic                               bag_ready,
    input logic [              `LG_JOB_W-1:0] bag_job,
    input logic [              `LG_BAG_W-1:0] bag_num,
    input logic                               bag_done_valid,
    input logic [              `LG_JOB_W-1:0] bag_done_job,
    input logic                               cmp_valid,
    input logic                               cmp_ready,
    input logic [            `LG_QUEUE_W-1:0] cmp_queue,
    input logic [             `LG_ADDR_W-1:0] cmp_addr,
    input logic [               `LG_CR_W-1:0] cmp_data,
    input logic                               cmp_done_valid,
    input logic                               ujob_valid,
    input logic                               ujob_ready,
    input logic [              `LG_JOB_W-1:0] ujob_job,
    input logic                               sq_req_valid,
    input logic                               sq_req_ready,
    input logic [             `LG_ADDR_W-1:0] sq_req_addr,
    input logic [           `LG_SR_TAG_W-1:0] sq_req_tag,
    input logic [            `LG_QUEUE_W-1:0] sq_req_queue,
    input logic                               admit_busy,
    input logic                               consume_valid,
    input logic [         `LG_NUM_QUEUES-1:0] desc_valid,
    input logic [         `LG_NUM_QUEUES-1:0] running,
    input logic [         `LG_NUM_QUEUES-1:0] fetch_en,
    input logic [         `LG_NUM_QUEUES-1:0] in_abort,
    input logic [           `LG_NUM_JOBS-1:0] rec_want,
    input logic                               rec_take_valid,
    input logic [              `LG_JOB_W-1:0] rec_take_job,
    input logic                               rej_valid,
    input logic                               rej_ready,
    input logic [            `LG_QUEUE_W-1:0] rej_queue
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    wire [`LG_QS_W-1:0] abort_state = q_state[abort_req_queue*`LG_QS_W+:`LG_QS_W];

    // Our own copy of the fields the rules below read, taken from the
    // context write
    logic [`LG_NUM_JOBS-1:0] slot_op;
    logic [`LG_BAG_W-1:0] slot_bags[`LG_NUM_JOBS];
    logic [31:0] slot_tag[`LG_NUM_JOBS];
    logic [`LG_TABLE_W-1:0] slot_table[`LG_NUM_JOBS];
    logic slot_gen[`LG_NUM_JOBS];

    always_ff @(posedge clk) begin
        if (jctx_valid) begin
            slot_op[jctx_job]    <= jctx_info[`LG_JI_OP];
            slot_bags[jctx_job]  <= jctx_info[`LG_JI_BAGS+:`LG_BAG_W];
            slot_tag[jctx_job]   <= jctx_info[`LG_JI_TAG+:32];
            slot_table[jctx_job] <= jctx_info[`LG_JI_TABLE+:`LG_TABLE_W];
            slot_gen[jctx_job]   <= jctx_info[`LG_JI_GEN_SLOT];
        end
    end

    // Slot life after its job: the record goes out, its write response
    // returns, then the reference count is given back. We find the slot of a
    // record by queue and tag, which needs tags unique among a queue's live
    // jobs, as the testbench submits them.
    logic [`LG_NUM_JOBS-1:0] await_record;
    logic [`LG_NUM_JOBS-1:0] record_sent;
    logic [`LG_NUM_JOBS-1:0] await_release;
    int                      response_slot [$];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            await_record  <= '0;
            record_sent   <= '0;
            await_release <= '0;
            response_slot.delete();
        end else begin
            automatic logic [`LG_NUM_JOBS-1:0] record_next = await_record;
            automatic logic [`LG_NUM_JOBS-1:0] sent_next = record_sent;
            automatic logic [`LG_NUM_JOBS-1:0] release_next = await_release;

            if (rel_valid) begin
                for (int j = 0; j < `LG_NUM_JOBS; j++) begin
                    if (await_release[j] && slot_table[j] == rel_table && slot_gen[j] == rel_slot) begin
                        release_next[j] = 1'b0;
                        break;
                    end
                end
            end

            if (cmp_done_valid && response_slot.size() != 0) begin
                automatic int slot = response_slot.pop_front();
                if (slot >= 0) begin
                    record_next[slot]  = 1'b0;
                    sent_next[slot]    = 1'b0;
                    release_next[slot] = 1'b1;
                end
            end

            if (cmp_valid && cmp_ready) begin
                automatic int slot = -1;
                if (cmp_data[`LG_CR_STATUS+:8] != `LG_CS_REJECTED) begin
                    for (int k = 0; k < 2; k++) begin
                        automatic int j = 2 * cmp_queue + k;
                        if (await_record[j] && !record_sent[j] && slot_tag[j] == cmp_data[`LG_CR_TAG+:32]) begin
                            slot = j;
                        end
                    end
                    if (slot >= 0) begin
                        sent_next[slot] = 1'b1;
                    end
                end
                response_slot.push_back(slot);
            end

            if (jctx_valid) begin
                record_next[jctx_job] = 1'b1;
            end

            await_record  <= record_next;
            record_sent   <= sent_next;
            await_release <= release_next;
        end
    end

    // A slot is written again only after its record and its release
    a_slot_reuse :
    assert property (jctx_valid |-> !await_record[jctx_job] && !await_release[jctx_job])
    else $error("job slot %0d written while it awaits its record or its release", jctx_job);

    // The context write and the valid bit change on one edge
    a_jctx_free :
    assert property (jctx_valid |-> !job_valid[jctx_job]);
    a_jctx_edge :
    assert property (jctx_valid |=> job_valid[$past(jctx_job)]);
    a_valid_rise :
    assert property (job_valid != 0 && $past(
        rst_n
    ) |-> ((job_valid & ~$past(
        job_valid
    )) == 0) || ($past(
        jctx_valid
    ) && ((job_valid & ~$past(
        job_valid
    )) == (`LG_NUM_JOBS'(1) << $past(
        jctx_job
    )))));

    // Every record of an admitted job closes a slot that awaits it
    a_record_slot :
    assert property (cmp_valid && cmp_ready && cmp_data[`LG_CR_STATUS+:8] !=
    `LG_CS_REJECTED
    |-> (await_record[2*cmp_queue] && !record_sent[2*cmp_queue]) ||
        (await_record[2*cmp_queue+1] && !record_sent[2*cmp_queue+1]));

    // Offers hold until taken
    // A bag of a queue whose abort is pending may be withdrawn
    a_bag_hold :
    assert property (bag_valid && !bag_ready && (q_state[bag_job[`LG_JOB_W-1:1]*`LG_QS_W+:`LG_QS_W] != `LG_QS_ABORTING)
                     |=> bag_valid && $stable(
        bag_job
    ) && $stable(
        bag_num
    ));
    a_cmp_hold :
    assert property (cmp_valid && !cmp_ready |=> cmp_valid && $stable(
        cmp_queue
    ) && $stable(
        cmp_addr
    ) && $stable(
        cmp_data
    ));
    a_ujob_hold :
    assert property (ujob_valid && !ujob_ready |=> ujob_valid && $stable(ujob_job));
    // A descriptor read of a queue that has stopped is withdrawn, at the
    // latest in the cycle after its fetch enable falls
    a_sq_hold :
    assert property (sq_req_valid && !sq_req_ready && fetch_en[sq_req_queue] |=>
        sq_req_valid && $stable(
        sq_req_addr
    ) && $stable(
        sq_req_tag
    ));

    logic [`LG_NUM_QUEUES-1:0] fetch_en_past;

    always_ff @(posedge clk) fetch_en_past <= fetch_en;

    a_sq_stop :
    assert property (sq_req_valid |-> fetch_en_past[sq_req_queue]);

    // Offers name live jobs of the right kind
    a_bag_job :
    assert property (bag_valid |-> job_valid[bag_job] && slot_op[bag_job] == `LG_OP_GATHER);
    a_bag_range :
    assert property (bag_valid |-> bag_num < slot_bags[bag_job]);
    a_ujob_job :
    assert property (ujob_valid |-> job_valid[ujob_job] && slot_op[ujob_job] == `LG_OP_UPDATE);
    a_done_job :
    assert property (bag_done_valid |-> job_valid[bag_done_job]);

    // Records and addresses
    a_cmp_align :
    assert property (cmp_valid |-> cmp_addr[4:0] == 5'd0);
    a_cmp_queue :
    assert property (cmp_valid |-> cmp_data[`LG_CR_QUEUE+:8] == {4'd0, cmp_queue});
    a_sq_align :
    assert property (sq_req_valid |-> sq_req_addr[6:0] == 7'd0);

    // Records of aborting queues go first
    logic [`LG_NUM_JOBS-1:0] job_in_abort;

    always_comb begin
        for (int j = 0; j < `LG_NUM_JOBS; j++) job_in_abort[j] = in_abort[j/2];
    end

    wire urgent_wait = ((rec_want & job_in_abort) != 0) || (rej_valid && in_abort[rej_queue]);
    wire take_normal = (rec_take_valid && !in_abort[rec_take_job[`LG_JOB_W-1:1]]) || (rej_ready && !in_abort[rej_queue]);
    wire take_urgent = (rec_take_valid && in_abort[rec_take_job[`LG_JOB_W-1:1]]) || (rej_ready && in_abort[rej_queue]);

    a_cmpl_abort_first :
    assert property (take_normal |-> !urgent_wait)
    else $error("a record of a running queue was taken ahead of an aborting queue's record");

    a_take_want :
    assert property (rec_take_valid |-> rec_want[rec_take_job]);
    a_take_reject :
    assert property (rej_ready |-> rej_valid && !rec_take_valid);

    // Records taken and not yet answered, as lg_queue_cmpl counts them
    int records_out;

    always_ff @(posedge clk) begin
        if (!rst_n) records_out <= 0;
        else records_out <= records_out + int'(rec_take_valid || rej_ready) - int'(cmp_done_valid);
    end

    // The pipeline takes a waiting record of an aborting queue whenever its
    // first stage can load
    a_cmpl_abort_take :
    assert property (urgent_wait && (!cmp_valid || cmp_ready) && records_out < 32 |-> take_urgent)
    else $error("a record of an aborting queue waited with the record pipeline free");

    // Admission
    a_adm_pulse :
    assert property (adm_valid |=> !adm_valid);
    a_adm_busy :
    assert property (adm_valid |-> admit_busy);
    a_consume :
    assert property (consume_valid |-> !admit_busy && (desc_valid & running) != 0);

    // Abort requests come one cycle at a time for a queue that is aborting
    a_abort_pulse :
    assert property (abort_req_valid |=> !abort_req_valid || $changed(abort_req_queue));
    a_abort_state :
    assert property (abort_req_valid |-> abort_state == `LG_QS_ABORTING);

    // Framing follows the state
    genvar q;
    generate
        for (q = 0; q < `LG_NUM_QUEUES; q = q + 1) begin : g_frame
            wire [`LG_QS_W-1:0] state = q_state[q*`LG_QS_W+:`LG_QS_W];
            a_frame :
            assert property (q_frame_en[q] |->
                state == `LG_QS_RUNNING || state == `LG_QS_DRAINING || state == `LG_QS_ERROR);
        end
    endgenerate

    wire unused_bits = |{jctx_info};

endmodule
