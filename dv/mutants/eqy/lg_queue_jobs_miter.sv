`include "lg_defines.vh"

// Gold and gate lg_queue_jobs, each with its own lg_queue_cmpl, on the same inputs
module lg_queue_jobs_miter (
    input wire clk,
    input wire rst_n,
    input wire wr_valid,
    input wire [            `LG_JOB_W-1:0] wr_job,
    input wire wr_op,
    input wire [            `LG_BAG_W-1:0] wr_bags,
    input wire [                     31:0] wr_tag,
    input wire [            `LG_GEN_W-1:0] wr_gen,
    input wire [          `LG_TABLE_W-1:0] wr_table,
    input wire wr_gen_slot,
    input wire [       `LG_NUM_QUEUES-1:0] frame_en,
    input wire [     `LG_NUM_QUEUES*4-1:0] weight,
    input wire abort_mark_valid,
    input wire [          `LG_QUEUE_W-1:0] abort_mark_queue,
    input wire abort_done_valid,
    input wire [          `LG_QUEUE_W-1:0] abort_done_queue,
    input wire [       `LG_NUM_QUEUES-1:0] offer_cancel,
    input wire unstage_valid,
    input wire [          `LG_QUEUE_W-1:0] unstage_queue,
    input wire bag_ready,
    input wire frm_valid,
    input wire [            `LG_JOB_W-1:0] frm_job,
    input wire bag_done_valid,
    input wire [            `LG_JOB_W-1:0] bag_done_job,
    input wire bag_done_err,
    input wire ujob_ready,
    input wire ujob_done_valid,
    input wire [            `LG_JOB_W-1:0] ujob_done_job,
    input wire [                      7:0] ujob_done_status,
    input wire [      `LG_UPD_COUNT_W-1:0] ujob_done_count,
    input wire [      `LG_UPD_COUNT_W-1:0] ujob_done_errors,
    input wire [`LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg,
    input wire [           `LG_NUM_QUEUES-1:0] q_cq_reset,
    input wire [           `LG_NUM_QUEUES-1:0] q_aborting,
    input wire reserve_valid,
    input wire [              `LG_QUEUE_W-1:0] reserve_queue,
    input wire rej_valid,
    input wire [              `LG_QUEUE_W-1:0] rej_queue,
    input wire [                         31:0] rej_tag,
    input wire [                          7:0] rej_cause,
    input wire [                          7:0] rej_table,
    input wire rel_req_valid,
    input wire [              `LG_TABLE_W-1:0] rel_req_table,
    input wire rel_req_slot,
    input wire cmp_ready,
    input wire cmp_done_valid,
    input wire [              `LG_QUEUE_W-1:0] cmp_done_queue,
    input wire [                          1:0] cmp_done_resp
);

    wire [         `LG_NUM_JOBS-1:0] gold_job_valid;
    wire [         `LG_NUM_JOBS-1:0] gate_job_valid;
    wire [         `LG_NUM_JOBS-1:0] gold_rec_want;
    wire [         `LG_NUM_JOBS-1:0] gate_rec_want;
    wire [       `LG_NUM_JOBS*8-1:0] gold_rec_status;
    wire [       `LG_NUM_JOBS*8-1:0] gate_rec_status;
    wire [      `LG_NUM_JOBS*32-1:0] gold_rec_bags;
    wire [      `LG_NUM_JOBS*32-1:0] gate_rec_bags;
    wire [      `LG_NUM_JOBS*32-1:0] gold_rec_err_bags;
    wire [      `LG_NUM_JOBS*32-1:0] gate_rec_err_bags;
    wire [       `LG_NUM_QUEUES-1:0] gold_offer_busy;
    wire [       `LG_NUM_QUEUES-1:0] gate_offer_busy;
    wire [       `LG_NUM_QUEUES-1:0] gold_queue_quiet;
    wire [       `LG_NUM_QUEUES-1:0] gate_queue_quiet;
    wire gold_bag_valid;
    wire gate_bag_valid;
    wire [            `LG_JOB_W-1:0] gold_bag_job;
    wire [            `LG_JOB_W-1:0] gate_bag_job;
    wire [            `LG_BAG_W-1:0] gold_bag_num;
    wire [            `LG_BAG_W-1:0] gate_bag_num;
    wire gold_ujob_valid;
    wire gate_ujob_valid;
    wire [            `LG_JOB_W-1:0] gold_ujob_job;
    wire [            `LG_JOB_W-1:0] gate_ujob_job;
    wire [           `LG_NUM_QUEUES-1:0] gold_cq_room;
    wire [           `LG_NUM_QUEUES-1:0] gate_cq_room;
    wire [           `LG_NUM_QUEUES-1:0] gold_cq_settled;
    wire [           `LG_NUM_QUEUES-1:0] gate_cq_settled;
    wire [        `LG_NUM_QUEUES*16-1:0] gold_cq_tail;
    wire [        `LG_NUM_QUEUES*16-1:0] gate_cq_tail;
    wire gold_rec_take_valid;
    wire gate_rec_take_valid;
    wire [                `LG_JOB_W-1:0] gold_rec_take_job;
    wire [                `LG_JOB_W-1:0] gate_rec_take_job;
    wire gold_rej_ready;
    wire gate_rej_ready;
    wire gold_rel_req_ready;
    wire gate_rel_req_ready;
    wire gold_rel_valid;
    wire gate_rel_valid;
    wire [              `LG_TABLE_W-1:0] gold_rel_table;
    wire [              `LG_TABLE_W-1:0] gate_rel_table;
    wire gold_rel_slot;
    wire gate_rel_slot;
    wire gold_free_valid;
    wire gate_free_valid;
    wire [                `LG_JOB_W-1:0] gold_free_job;
    wire [                `LG_JOB_W-1:0] gate_free_job;
    wire [           `LG_NUM_QUEUES-1:0] gold_comp_pulse;
    wire [           `LG_NUM_QUEUES-1:0] gate_comp_pulse;
    wire [           `LG_NUM_QUEUES-1:0] gold_write_err;
    wire [           `LG_NUM_QUEUES-1:0] gate_write_err;
    wire gold_cmp_valid;
    wire gate_cmp_valid;
    wire [              `LG_QUEUE_W-1:0] gold_cmp_queue;
    wire [              `LG_QUEUE_W-1:0] gate_cmp_queue;
    wire [               `LG_ADDR_W-1:0] gold_cmp_addr;
    wire [               `LG_ADDR_W-1:0] gate_cmp_addr;
    wire [                 `LG_CR_W-1:0] gold_cmp_data;
    wire [                 `LG_CR_W-1:0] gate_cmp_data;

    lg_queue_jobs gold (
        .clk (clk),
        .rst_n (rst_n),
        .wr_valid (wr_valid),
        .wr_job (wr_job),
        .wr_op (wr_op),
        .wr_bags (wr_bags),
        .frame_en (frame_en),
        .weight (weight),
        .abort_mark_valid (abort_mark_valid),
        .abort_mark_queue (abort_mark_queue),
        .abort_done_valid (abort_done_valid),
        .abort_done_queue (abort_done_queue),
        .offer_cancel (offer_cancel),
        .unstage_valid (unstage_valid),
        .unstage_queue (unstage_queue),
        .rec_take_valid (gold_rec_take_valid),
        .rec_take_job (gold_rec_take_job),
        .free_valid (gold_free_valid),
        .free_job (gold_free_job),
        .job_valid (gold_job_valid),
        .rec_want (gold_rec_want),
        .rec_status (gold_rec_status),
        .rec_bags (gold_rec_bags),
        .rec_err_bags (gold_rec_err_bags),
        .offer_busy (gold_offer_busy),
        .queue_quiet (gold_queue_quiet),
        .bag_valid (gold_bag_valid),
        .bag_ready (bag_ready),
        .bag_job (gold_bag_job),
        .bag_num (gold_bag_num),
        .frm_valid (frm_valid),
        .frm_job (frm_job),
        .bag_done_valid (bag_done_valid),
        .bag_done_job (bag_done_job),
        .bag_done_err (bag_done_err),
        .ujob_valid (gold_ujob_valid),
        .ujob_ready (ujob_ready),
        .ujob_job (gold_ujob_job),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job (ujob_done_job),
        .ujob_done_status (ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors (ujob_done_errors)
    );

    lg_queue_jobs_gate gate (
        .clk (clk),
        .rst_n (rst_n),
        .wr_valid (wr_valid),
        .wr_job (wr_job),
        .wr_op (wr_op),
        .wr_bags (wr_bags),
        .frame_en (frame_en),
        .weight (weight),
        .abort_mark_valid (abort_mark_valid),
        .abort_mark_queue (abort_mark_queue),
        .abort_done_valid (abort_done_valid),
        .abort_done_queue (abort_done_queue),
        .offer_cancel (offer_cancel),
        .unstage_valid (unstage_valid),
        .unstage_queue (unstage_queue),
        .rec_take_valid (gate_rec_take_valid),
        .rec_take_job (gate_rec_take_job),
        .free_valid (gate_free_valid),
        .free_job (gate_free_job),
        .job_valid (gate_job_valid),
        .rec_want (gate_rec_want),
        .rec_status (gate_rec_status),
        .rec_bags (gate_rec_bags),
        .rec_err_bags (gate_rec_err_bags),
        .offer_busy (gate_offer_busy),
        .queue_quiet (gate_queue_quiet),
        .bag_valid (gate_bag_valid),
        .bag_ready (bag_ready),
        .bag_job (gate_bag_job),
        .bag_num (gate_bag_num),
        .frm_valid (frm_valid),
        .frm_job (frm_job),
        .bag_done_valid (bag_done_valid),
        .bag_done_job (bag_done_job),
        .bag_done_err (bag_done_err),
        .ujob_valid (gate_ujob_valid),
        .ujob_ready (ujob_ready),
        .ujob_job (gate_ujob_job),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job (ujob_done_job),
        .ujob_done_status (ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors (ujob_done_errors)
    );

    lg_queue_cmpl gold_cmpl (
        .clk (clk),
        .rst_n (rst_n),
        .q_cfg (q_cfg),
        .q_cq_reset (q_cq_reset),
        .q_aborting (q_aborting),
        .reserve_valid (reserve_valid),
        .reserve_queue (reserve_queue),
        .cq_room (gold_cq_room),
        .cq_settled (gold_cq_settled),
        .cq_tail (gold_cq_tail),
        .job_valid (gold_job_valid),
        .wr_valid (wr_valid),
        .wr_job (wr_job),
        .wr_tag (wr_tag),
        .wr_gen (wr_gen),
        .wr_table (wr_table),
        .wr_gen_slot (wr_gen_slot),
        .rec_want (gold_rec_want),
        .rec_status (gold_rec_status),
        .rec_bags (gold_rec_bags),
        .rec_err_bags (gold_rec_err_bags),
        .rec_take_valid (gold_rec_take_valid),
        .rec_take_job (gold_rec_take_job),
        .rej_valid (rej_valid),
        .rej_ready (gold_rej_ready),
        .rej_queue (rej_queue),
        .rej_tag (rej_tag),
        .rej_cause (rej_cause),
        .rej_table (rej_table),
        .rel_req_valid (rel_req_valid),
        .rel_req_ready (gold_rel_req_ready),
        .rel_req_table (rel_req_table),
        .rel_req_slot (rel_req_slot),
        .rel_valid (gold_rel_valid),
        .rel_table (gold_rel_table),
        .rel_slot (gold_rel_slot),
        .free_valid (gold_free_valid),
        .free_job (gold_free_job),
        .comp_pulse (gold_comp_pulse),
        .write_err (gold_write_err),
        .cmp_valid (gold_cmp_valid),
        .cmp_ready (cmp_ready),
        .cmp_queue (gold_cmp_queue),
        .cmp_addr (gold_cmp_addr),
        .cmp_data (gold_cmp_data),
        .cmp_done_valid (cmp_done_valid),
        .cmp_done_queue (cmp_done_queue),
        .cmp_done_resp (cmp_done_resp)
    );

    lg_queue_cmpl gate_cmpl (
        .clk (clk),
        .rst_n (rst_n),
        .q_cfg (q_cfg),
        .q_cq_reset (q_cq_reset),
        .q_aborting (q_aborting),
        .reserve_valid (reserve_valid),
        .reserve_queue (reserve_queue),
        .cq_room (gate_cq_room),
        .cq_settled (gate_cq_settled),
        .cq_tail (gate_cq_tail),
        .job_valid (gate_job_valid),
        .wr_valid (wr_valid),
        .wr_job (wr_job),
        .wr_tag (wr_tag),
        .wr_gen (wr_gen),
        .wr_table (wr_table),
        .wr_gen_slot (wr_gen_slot),
        .rec_want (gate_rec_want),
        .rec_status (gate_rec_status),
        .rec_bags (gate_rec_bags),
        .rec_err_bags (gate_rec_err_bags),
        .rec_take_valid (gate_rec_take_valid),
        .rec_take_job (gate_rec_take_job),
        .rej_valid (rej_valid),
        .rej_ready (gate_rej_ready),
        .rej_queue (rej_queue),
        .rej_tag (rej_tag),
        .rej_cause (rej_cause),
        .rej_table (rej_table),
        .rel_req_valid (rel_req_valid),
        .rel_req_ready (gate_rel_req_ready),
        .rel_req_table (rel_req_table),
        .rel_req_slot (rel_req_slot),
        .rel_valid (gate_rel_valid),
        .rel_table (gate_rel_table),
        .rel_slot (gate_rel_slot),
        .free_valid (gate_free_valid),
        .free_job (gate_free_job),
        .comp_pulse (gate_comp_pulse),
        .write_err (gate_write_err),
        .cmp_valid (gate_cmp_valid),
        .cmp_ready (cmp_ready),
        .cmp_queue (gate_cmp_queue),
        .cmp_addr (gate_cmp_addr),
        .cmp_data (gate_cmp_data),
        .cmp_done_valid (cmp_done_valid),
        .cmp_done_queue (cmp_done_queue),
        .cmp_done_resp (cmp_done_resp)
    );


    localparam NJ = `LG_NUM_JOBS;
    localparam NQ = `LG_NUM_QUEUES;

    // Outputs other than rec_status, which only lg_queue_cmpl reads
    wire outputs_same = ({gold_job_valid, gold_rec_want, gold_rec_bags, gold_rec_err_bags,
                          gold_offer_busy, gold_queue_quiet, gold_bag_valid, gold_bag_job, gold_bag_num,
                          gold_ujob_valid, gold_ujob_job} ==
                         {gate_job_valid, gate_rec_want, gate_rec_bags, gate_rec_err_bags,
                          gate_offer_busy, gate_queue_quiet, gate_bag_valid, gate_bag_job, gate_bag_num,
                          gate_ujob_valid, gate_ujob_job}) &&
                        ({gold_cq_room, gold_cq_settled, gold_cq_tail, gold_rec_take_valid, gold_rec_take_job,
                          gold_rej_ready, gold_rel_req_ready, gold_rel_valid, gold_rel_table, gold_rel_slot,
                          gold_free_valid, gold_free_job, gold_comp_pulse, gold_write_err, gold_cmp_valid,
                          gold_cmp_queue, gold_cmp_addr, gold_cmp_data} ==
                         {gate_cq_room, gate_cq_settled, gate_cq_tail, gate_rec_take_valid, gate_rec_take_job,
                          gate_rej_ready, gate_rel_req_ready, gate_rel_valid, gate_rel_table, gate_rel_slot,
                          gate_free_valid, gate_free_job, gate_comp_pulse, gate_write_err, gate_cmp_valid,
                          gate_cmp_queue, gate_cmp_addr, gate_cmp_data});

`define LG_SAME(path) (gold.path == gate.path)
`define LG_CMPL_SAME(path) (gold_cmpl.path == gate_cmpl.path)

    // Slot flags, offers and arbiters
    wire control_same = `LG_SAME(valid_reg) && `LG_SAME(op_reg) && `LG_SAME(want_reg) && `LG_SAME(closed_reg) &&
                        `LG_SAME(update_wait_reg) && `LG_SAME(update_run_reg) && `LG_SAME(older_reg) &&
                        `LG_SAME(last_grant_reg) && `LG_SAME(bag_valid_reg) && `LG_SAME(bag_job_reg) &&
                        `LG_SAME(bag_num_reg) && `LG_SAME(ujob_valid_reg) && `LG_SAME(ujob_job_reg) &&
                        `LG_SAME(u_wrr.holder_reg) && `LG_SAME(u_wrr.credit_reg) &&
                        `LG_SAME(u_wrr.holding_reg) && `LG_SAME(u_wrr.u_rr.ptr_reg) &&
                        `LG_SAME(u_update_arb.ptr_reg);

    // Slot counters and contexts, and more_reg, aborted_reg and rec_status of valid slots
    wire [NJ-1:0] slots_same;
    wire [NJ-1:0] valid_same;
    wire [NJ-1:0] idle_clear;
    wire [NQ-1:0] staged_same;

    genvar j;
    genvar q;
    generate
        for (j = 0; j < NJ; j = j + 1) begin : g_slot
            assign slots_same[j] = `LG_SAME(update_status_reg[j]) && `LG_SAME(next_bag_reg[j]) &&
                                   `LG_SAME(last_bag_reg[j]) && `LG_SAME(done_bags_reg[j]) &&
                                   `LG_SAME(err_bags_reg[j]) && `LG_SAME(inflight_reg[j]) &&
                                   `LG_CMPL_SAME(u_ctx.ctx_reg[j]);
            assign valid_same[j] = !gold.valid_reg[j] ||
                                   (`LG_SAME(more_reg[j]) && `LG_SAME(aborted_reg[j]) &&
                                    (gold_rec_status[j*8+:8] == gate_rec_status[j*8+:8]));

            // A free slot has no update waiting or running and wants no record
            assign idle_clear[j] = gold.valid_reg[j] ||
                                   (!gold.update_wait_reg[j] && !gold.update_run_reg[j] && !gold.want_reg[j]);
        end

        for (q = 0; q < NQ; q = q + 1) begin : g_staged
            assign staged_same[q] = `LG_SAME(g_staged[q].staged_reg);
        end
    endgenerate

    // Completion pipeline, arbiter and pending FIFO
    wire cmpl_same = `LG_CMPL_SAME(stage_valid_reg) && `LG_CMPL_SAME(out_valid_reg) &&
                     `LG_CMPL_SAME(outstanding_reg) && `LG_CMPL_SAME(stage_reject_reg) &&
                     `LG_CMPL_SAME(stage_job_reg) && `LG_CMPL_SAME(stage_queue_reg) &&
                     `LG_CMPL_SAME(stage_record_reg) && `LG_CMPL_SAME(stage_base_reg) &&
                     `LG_CMPL_SAME(stage_index_reg) && `LG_CMPL_SAME(out_reject_reg) &&
                     `LG_CMPL_SAME(out_job_reg) && `LG_CMPL_SAME(out_queue_reg) &&
                     `LG_CMPL_SAME(out_record_reg) && `LG_CMPL_SAME(out_addr_reg) &&
                     `LG_CMPL_SAME(u_arb.ptr_reg) && `LG_CMPL_SAME(u_urgent_arb.ptr_reg) &&
                     `LG_CMPL_SAME(u_pending.store_reg) &&
                     `LG_CMPL_SAME(u_pending.wr_ptr_reg) && `LG_CMPL_SAME(u_pending.rd_ptr_reg) &&
                     `LG_CMPL_SAME(u_pending.count_reg) && `LG_CMPL_SAME(rel_valid) &&
                     `LG_CMPL_SAME(rel_table) && `LG_CMPL_SAME(rel_slot) && `LG_CMPL_SAME(comp_pulse) &&
                     `LG_CMPL_SAME(write_err);
    wire [NQ-1:0] rings_same;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_ring
            assign rings_same[q] = `LG_CMPL_SAME(issue_reg[q]) && `LG_CMPL_SAME(tail_reg[q]) &&
                                   `LG_CMPL_SAME(reserved_reg[q]);
        end
    endgenerate

    // The record arbiters only grant a requesting source, which holds while
    // their pointers stay inside the 33 sources
    wire pointer_inside = (gold_cmpl.u_arb.ptr_reg < NJ + 1) && (gold_cmpl.u_urgent_arb.ptr_reg < NJ + 1);

`undef LG_SAME
`undef LG_CMPL_SAME

    // Both copies start from the same register contents. The reset is a free
    // input, so the proof covers every reset sequence.
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (control_same && &slots_same && &valid_same && &staged_same && &idle_clear && cmpl_same &&
                    &rings_same && pointer_inside);
        end
    end

    // Interface rule assumed here: a bag ends only for a valid job slot.
    // Simulation checks it with a_bag_done_slot of the output checker, but
    // no proof covers it. Without it, a bag_done on a free slot at its last
    // bag asks for a record in the design and not with the fault.
    always @(*) begin
        assume (!bag_done_valid || gold_job_valid[bag_done_job]);
    end

    // Equal outputs, and rec_status equal on every valid slot, which is
    // every slot lg_queue_cmpl takes a record of
    always @(*) begin
        assert (outputs_same);
        assert (control_same);
        assert (&slots_same);
        assert (&valid_same);
        assert (&staged_same);
        assert (&idle_clear);
        assert (cmpl_same);
        assert (&rings_same);
        assert (pointer_inside);
    end

endmodule
