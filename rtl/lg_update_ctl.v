`include "lg_defines.vh"

// Control half of the update unit. Indices from the front end are taken in
// order into eight update slots, and each slot reads its gradient row (and
// for row-wise Adagrad its state word), makes its one tracker lookup, writes
// the row and the state, invalidates the cache line and releases its write
// hazard. A slot waits for its state read and lookup until no older live slot
// holds the same row, so a repeated row is applied in index order.
module lg_update_ctl (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    input  wire                             abort_valid,
    input  wire [       `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [       `LG_NUM_QUEUES-1:0] abort_active,
    output wire [       `LG_NUM_QUEUES-1:0] update_q_busy,
    // Write hazards
    input  wire                             haz_take_valid,
    input  wire [          `LG_USLOT_W-1:0] haz_take_slot,
    input  wire [       `LG_NUM_USLOTS-1:0] haz_write_ok,
    output wire                             haz_release_valid,
    output wire [          `LG_USLOT_W-1:0] haz_release_slot,
    // Jobs
    input  wire                             ujob_valid,
    output wire                             ujob_ready,
    input  wire [            `LG_JOB_W-1:0] ujob_job,
    output wire                             ujob_done_valid,
    output wire [            `LG_JOB_W-1:0] ujob_done_job,
    output wire [                      7:0] ujob_done_status,
    output wire [      `LG_UPD_COUNT_W-1:0] ujob_done_count,
    output wire [      `LG_UPD_COUNT_W-1:0] ujob_done_errors,
    // Stream reads
    output wire                             su_req_valid,
    input  wire                             su_req_ready,
    output wire [           `LG_ADDR_W-1:0] su_req_addr,
    output wire [          `LG_BEATS_W-1:0] su_req_beats,
    output wire [         `LG_SR_TAG_W-1:0] su_req_tag,
    output wire [          `LG_QUEUE_W-1:0] su_req_queue,
    input  wire                             sr_valid,
    input  wire [      `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [         `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [           `LG_DATA_W-1:0] sr_data,
    input  wire [                      1:0] sr_resp,
    input  wire                             sr_last,
    // Row lookup
    output wire                             ul_valid,
    input  wire                             ul_ready,
    output wire [          `LG_USLOT_W-1:0] ul_slot,
    output wire [            `LG_JOB_W-1:0] ul_job,
    output wire [          `LG_TABLE_W-1:0] ul_table,
    output wire                             ul_gen_slot,
    output wire [            `LG_ROW_W-1:0] ul_row,
    output wire [          `LG_BEATS_W-1:0] ul_beats,
    // Row delivery, watched
    input  wire                             cv_valid,
    input  wire                             cv_update,
    input  wire [          `LG_USLOT_W-1:0] cv_uslot,
    input  wire                             cv_last,
    input  wire                             cv_end,
    input  wire [                      1:0] cv_resp,
    input  wire                             cv_ready_update,
    // Writes
    output wire                             uw_valid,
    input  wire                             uw_ready,
    output wire [           `LG_ADDR_W-1:0] uw_addr,
    output wire [          `LG_BEATS_W-1:0] uw_beats,
    output wire [           `LG_DATA_W-1:0] uw_data,
    output wire [           `LG_STRB_W-1:0] uw_strb,
    output wire                             uw_last,
    input  wire                             uw_done_valid,
    input  wire [                      1:0] uw_done_resp,
    output wire                             uinv_valid,
    input  wire                             uinv_ready,
    output wire [          `LG_TABLE_W-1:0] uinv_table,
    output wire                             uinv_slot,
    output wire [            `LG_ROW_W-1:0] uinv_row,
    // Error records
    output wire                             ue_valid,
    input  wire                             ue_ready,
    output wire [            `LG_JOB_W-1:0] ue_job,
    output wire [            `LG_POS_W-1:0] ue_pos,
    output wire [             `LG_EC_W-1:0] ue_cause,
    output wire [                      1:0] ue_resp,
    input  wire                             ue_done_valid,
    input  wire [                      1:0] ue_done_resp,
    // Data half
    output wire                             sd_start_valid,
    output wire [          `LG_USLOT_W-1:0] sd_start_slot,
    output wire [            `LG_JOB_W-1:0] sd_start_job,
    output wire [                      5:0] sd_start_grad_offset,
    output wire [                      5:0] sd_start_row_offset,
    output wire                             sd_grad_valid,
    output wire [          `LG_USLOT_W-1:0] sd_grad_slot,
    output wire [          `LG_BEATS_W-1:0] sd_grad_beat,
    output wire [           `LG_DATA_W-1:0] sd_grad_data,
    output wire                             sd_grad_done_valid,
    output wire [          `LG_USLOT_W-1:0] sd_grad_done_slot,
    output wire                             sd_state_valid,
    output wire [          `LG_USLOT_W-1:0] sd_state_slot,
    output wire [                     31:0] sd_state_value,
    input  wire                             ds_step_valid,
    input  wire [          `LG_USLOT_W-1:0] ds_step_slot,
    input  wire                             ds_done_valid,
    input  wire [          `LG_USLOT_W-1:0] ds_done_slot,
    input  wire [                     31:0] ds_done_state,
    output wire                             sd_write_valid,
    input  wire                             sd_write_ready,
    output wire [          `LG_USLOT_W-1:0] sd_write_slot,
    input  wire                             dw_valid,
    output wire                             dw_ready,
    input  wire [           `LG_DATA_W-1:0] dw_data,
    input  wire [           `LG_STRB_W-1:0] dw_strb,
    input  wire                             dw_last,
    output wire                             sd_cancel_valid,
    output wire [          `LG_USLOT_W-1:0] sd_cancel_slot
);

    localparam NS = `LG_NUM_USLOTS;
    localparam SW = `LG_USLOT_W;

    // Front end entry kinds
    localparam [1:0] KIND_ROW = 2'd0;
    localparam [1:0] KIND_SKIP = 2'd1;
    localparam [1:0] KIND_RECORD = 2'd2;
    localparam [1:0] KIND_END = 2'd3;

    // Stream-read request number of the state word
    localparam [3:0] REQ_STATE = 4'hF;

    integer i;
    genvar g;

    // ------------------------------------------------------------------
    // Stream-read responses of this unit, registered

    reg                    sr_valid_reg;
    reg [`LG_SR_TAG_W-1:0] sr_tag_reg;
    reg [  `LG_DATA_W-1:0] sr_data_reg;
    reg [             1:0] sr_resp_reg;
    reg                    sr_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sr_valid_reg <= 1'b0;
        end else begin
            sr_valid_reg <= sr_valid && (sr_client == `LG_SR_UPDATE);
        end
    end

    always @(posedge clk) begin
        sr_tag_reg  <= sr_tag;
        sr_data_reg <= sr_data;
        sr_resp_reg <= sr_resp;
        sr_last_reg <= sr_last;
    end

    wire                      index_beat = sr_valid_reg && sr_tag_reg[`LG_SR_TAG_W-1];
    wire                      slot_beat = sr_valid_reg && !sr_tag_reg[`LG_SR_TAG_W-1];
    wire [            SW-1:0] beat_slot = sr_tag_reg[6:4];
    wire [               3:0] beat_req = sr_tag_reg[3:0];
    wire                      beat_state = slot_beat && (beat_req == REQ_STATE);
    wire                      beat_grad = slot_beat && (beat_req != REQ_STATE);
    wire                      beat_bad = sr_resp_reg[1];

    // ------------------------------------------------------------------
    // Front end and job contexts

    wire                      fe_busy;
    wire [   `LG_QUEUE_W-1:0] fe_queue;
    wire                      fe_req_valid;
    wire                      fe_req_ready;
    wire [    `LG_ADDR_W-1:0] fe_req_addr;
    wire [   `LG_BEATS_W-1:0] fe_req_beats;
    wire [  `LG_SR_TAG_W-1:0] fe_req_tag;
    wire                      ix_valid;
    wire                      ix_ready;
    wire [               1:0] ix_kind;
    wire [               1:0] ix_ctx;
    wire [     `LG_JOB_W-1:0] ix_job;
    wire [     `LG_POS_W-1:0] ix_pos;
    wire [     `LG_KEY_W-1:0] ix_key;
    wire [    `LG_ADDR_W-1:0] ix_row_addr;
    wire [    `LG_ADDR_W-1:0] ix_grad_addr;
    wire [    `LG_ADDR_W-1:0] ix_state_addr;
    wire [   `LG_BEATS_W-1:0] ix_row_beats;
    wire [   `LG_BEATS_W-1:0] ix_grad_beats;
    wire                      ix_adagrad;
    wire [      `LG_EC_W-1:0] ix_cause;
    wire [               1:0] ix_resp;
    wire                      ctx_free;
    wire [               1:0] ctx_free_id;
    wire [               3:0] ctx_aborted;
    wire [`LG_NUM_QUEUES-1:0] ctx_q_busy;

    lg_update_index u_index (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_info     (job_info),
        .abort_valid  (abort_valid),
        .abort_mask   (abort_mask),
        .abort_active (abort_active),
        .ujob_valid   (ujob_valid),
        .ujob_ready   (ujob_ready),
        .ujob_job     (ujob_job),
        .ctx_free     (ctx_free),
        .ctx_free_id  (ctx_free_id),
        .busy         (fe_busy),
        .busy_queue   (fe_queue),
        .req_valid    (fe_req_valid),
        .req_ready    (fe_req_ready),
        .req_addr     (fe_req_addr),
        .req_beats    (fe_req_beats),
        .req_tag      (fe_req_tag),
        .beat_valid   (index_beat),
        .beat_tag     (sr_tag_reg),
        .beat_data    (sr_data_reg),
        .beat_resp    (sr_resp_reg),
        .beat_last    (sr_last_reg),
        .ix_valid     (ix_valid),
        .ix_ready     (ix_ready),
        .ix_kind      (ix_kind),
        .ix_ctx       (ix_ctx),
        .ix_job       (ix_job),
        .ix_pos       (ix_pos),
        .ix_key       (ix_key),
        .ix_row_addr  (ix_row_addr),
        .ix_grad_addr (ix_grad_addr),
        .ix_state_addr(ix_state_addr),
        .ix_row_beats (ix_row_beats),
        .ix_grad_beats(ix_grad_beats),
        .ix_adagrad   (ix_adagrad),
        .ix_cause     (ix_cause),
        .ix_resp      (ix_resp)
    );

    // Slot table, declared ahead of the arbiters that read it
    reg [NS-1:0] busy_reg;
    reg [NS-1:0] released_reg;
    reg [NS-1:0] cancelled_reg;
    reg [1:0] ctx_reg[0:NS-1];
    reg [`LG_JOB_W-1:0] job_reg[0:NS-1];
    reg [`LG_POS_W-1:0] pos_reg[0:NS-1];
    reg [`LG_KEY_W-1:0] key_reg[0:NS-1];
    reg [`LG_ADDR_W-1:0] row_addr_reg[0:NS-1];
    reg [`LG_ADDR_W-1:0] state_addr_reg[0:NS-1];
    reg [`LG_ADDR_W-1:0] grad_addr_reg[0:NS-1];
    reg [`LG_BEATS_W-1:0] row_beats_reg[0:NS-1];
    reg [`LG_BEATS_W-1:0] grad_left_reg[0:NS-1];
    reg [`LG_BEATS_W-1:0] grad_total_reg[0:NS-1];
    reg [`LG_BEATS_W-1:0] grad_recv_reg[0:NS-1];
    reg [2:0] grad_phase_reg[0:NS-1];
    reg [3:0] grad_req_reg[0:NS-1];
    reg [26:0] grad_count_reg[0:NS-1];
    reg [NS-1:0] adagrad_reg;
    reg [NS-1:0] err_reg;
    reg [NS-1:0] aborted_reg;
    reg [`LG_EC_W-1:0] err_cause_reg[0:NS-1];
    reg [1:0] err_resp_reg[0:NS-1];
    reg [NS-1:0] werr_reg;
    reg [1:0] wresp_reg[0:NS-1];
    reg [31:0] state_val_reg[0:NS-1];

    wire [NS-1:0] live = busy_reg & ~released_reg & ~cancelled_reg;

    // Front end head
    wire head_dropped = ctx_aborted[ix_ctx] || abort_active[ix_job[`LG_JOB_W-1:1]] ||
        (abort_valid && abort_mask[ix_job[`LG_JOB_W-1:1]]);
    wire head_row = ix_valid && (ix_kind == KIND_ROW) && !head_dropped;
    wire head_record = ix_valid && (ix_kind == KIND_RECORD) && !head_dropped;

    // Lowest free slot
    reg slot_free;
    reg [SW-1:0] slot_pick;

    always @(*) begin
        slot_free = 1'b0;
        slot_pick = {SW{1'b0}};
        for (i = NS - 1; i >= 0; i = i - 1) begin
            if (!busy_reg[i]) begin
                slot_free = 1'b1;
                slot_pick = i[SW-1:0];
            end
        end
    end

    wire          alloc = head_row && slot_free;

    // Older live slots with the same key
    reg  [NS-1:0] key_match;

    always @(*) begin
        for (i = 0; i < NS; i = i + 1) begin
            key_match[i] = live[i] && (key_reg[i] == ix_key);
        end
    end

    // Slot ends and records
    wire [NS-1:0] end_request;
    wire [NS-1:0] end_record;
    wire [NS-1:0] end_grant;
    wire [SW-1:0] end_index;
    wire          end_any;
    wire          rec_ready;
    wire          end_needs_record = end_record[end_index];
    wire          end_go = end_any && (!end_needs_record || rec_ready);
    wire          fe_record_go = head_record && !(end_any && end_needs_record) && rec_ready;

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_end_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (end_request),
        .advance    (end_go),
        .grant      (end_grant),
        .grant_index(end_index),
        .grant_valid(end_any)
    );

    wire head_pass = ix_valid && ((ix_kind == KIND_SKIP) || (ix_kind == KIND_END) || head_dropped);

    assign ix_ready = alloc || fe_record_go || head_pass;

    wire rec_from_slot = end_any && end_needs_record;
    wire [`LG_EC_W-1:0] slot_cause = cancelled_reg[end_index] ?
        (err_reg[end_index] ? err_cause_reg[end_index] : `LG_EC_ABORTED) : `LG_EC_WRITE;
    wire [1:0] slot_resp = cancelled_reg[end_index] ?
        (err_reg[end_index] ? err_resp_reg[end_index] : 2'b00) : wresp_reg[end_index];

    lg_update_jobs u_jobs (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort_valid     (abort_valid),
        .abort_mask      (abort_mask),
        .abort_active    (abort_active),
        .alloc_valid     (ujob_ready),
        .alloc_job       (ujob_job),
        .free_any        (ctx_free),
        .free_id         (ctx_free_id),
        .ctx_aborted     (ctx_aborted),
        .ctx_q_busy      (ctx_q_busy),
        .fe_row_valid    (alloc),
        .fe_skip_valid   (ix_valid && (ix_kind == KIND_SKIP) && !head_dropped),
        .fe_end_valid    (ix_valid && (ix_kind == KIND_END)),
        .fe_ctx          (ix_ctx),
        .applied_valid   (end_go && !end_needs_record),
        .applied_ctx     (ctx_reg[end_index]),
        .rec_valid       (rec_from_slot || head_record),
        .rec_ready       (rec_ready),
        .rec_new         (!rec_from_slot),
        .rec_ctx         (rec_from_slot ? ctx_reg[end_index] : ix_ctx),
        .rec_job         (rec_from_slot ? job_reg[end_index] : ix_job),
        .rec_pos         (rec_from_slot ? pos_reg[end_index] : ix_pos),
        .rec_cause       (rec_from_slot ? slot_cause : ix_cause),
        .rec_resp        (rec_from_slot ? slot_resp : ix_resp),
        .ue_valid        (ue_valid),
        .ue_ready        (ue_ready),
        .ue_job          (ue_job),
        .ue_pos          (ue_pos),
        .ue_cause        (ue_cause),
        .ue_resp         (ue_resp),
        .ue_done_valid   (ue_done_valid),
        .ue_done_resp    (ue_done_resp),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job   (ujob_done_job),
        .ujob_done_status(ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors(ujob_done_errors)
    );

    // ------------------------------------------------------------------
    // Per-slot requests

    reg  [NS-1:0] stepped_reg;
    reg  [NS-1:0] state_sent_reg;
    reg  [NS-1:0] state_out_reg;
    reg  [NS-1:0] lookup_sent_reg;
    reg  [NS-1:0] taken_reg;
    reg  [NS-1:0] delivered_reg;
    reg  [NS-1:0] computed_reg;
    reg  [NS-1:0] write_started_reg;
    reg  [NS-1:0] write_sent_reg;
    reg  [NS-1:0] inv_sent_reg;
    reg  [NS-1:0] inv_done_reg;
    reg  [   3:0] grad_out_reg      [0:NS-1];
    reg  [   1:0] bursts_out_reg    [0:NS-1];
    reg  [NS-1:0] dep_reg           [0:NS-1];

    wire [NS-1:0] eligible;
    wire [NS-1:0] stop;
    wire [NS-1:0] want_grad;
    wire [NS-1:0] want_state;
    wire [NS-1:0] want_lookup;
    wire [NS-1:0] want_write;
    wire [NS-1:0] want_cancel;
    wire [NS-1:0] want_inv;
    wire [NS-1:0] want_release;
    wire [NS-1:0] write_done;
    wire [NS-1:0] drained;
    wire [   3:0] grad_next         [0:NS-1];

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_want
            wire [3:0] block_room = 4'd8 - {1'b0, grad_addr_reg[g][8:6]};

            assign grad_next[g]    = (grad_left_reg[g] < {3'd0, block_room}) ? grad_left_reg[g][3:0] : block_room;
            assign eligible[g] = busy_reg[g] && ((dep_reg[g] & live) == {NS{1'b0}});
            assign stop[g] = cancelled_reg[g] || err_reg[g] || aborted_reg[g];
            assign want_grad[g]    = busy_reg[g] && !stop[g] && (grad_left_reg[g] != {`LG_BEATS_W{1'b0}})
                                     && (grad_out_reg[g] != 4'hF);
            assign want_state[g]   = busy_reg[g] && adagrad_reg[g] && eligible[g] && !state_sent_reg[g] && !stop[g];
            assign want_lookup[g]  = busy_reg[g] && stepped_reg[g] && eligible[g] && !lookup_sent_reg[g]
                                     && !stop[g];
            assign want_write[g]   = busy_reg[g] && computed_reg[g] && taken_reg[g] && haz_write_ok[g]
                                     && !write_started_reg[g] && !stop[g];
            assign want_cancel[g]  = busy_reg[g] && (err_reg[g] || aborted_reg[g]) && !write_started_reg[g]
                                     && !cancelled_reg[g];
            assign write_done[g] = write_sent_reg[g] && (bursts_out_reg[g] == 2'd0);
            assign want_inv[g]     = busy_reg[g] && !cancelled_reg[g] && write_done[g] && !inv_sent_reg[g];
            assign want_release[g] = busy_reg[g] && taken_reg[g] && !released_reg[g]
                                     && (cancelled_reg[g] || (write_done[g] && inv_done_reg[g]));
            assign drained[g]      = (grad_out_reg[g] == 4'd0) && !state_out_reg[g]
                                     && (!lookup_sent_reg[g] || delivered_reg[g]);
            assign end_request[g]  = busy_reg[g] && (cancelled_reg[g] ?
                                     (drained[g] && (!taken_reg[g] || released_reg[g])) : released_reg[g]);
            assign end_record[g] = cancelled_reg[g] || werr_reg[g];
        end
    endgenerate

    // ------------------------------------------------------------------
    // Stream-read requests: the front end and the slots' gradient and state
    // reads take turns

    reg                     su_valid_reg;
    reg  [  `LG_ADDR_W-1:0] su_addr_reg;
    reg  [ `LG_BEATS_W-1:0] su_beats_reg;
    reg  [`LG_SR_TAG_W-1:0] su_tag_reg;
    reg  [ `LG_QUEUE_W-1:0] su_queue_reg;

    wire [            NS:0] su_request = {fe_req_valid, want_grad | want_state};
    wire [            NS:0] su_grant;
    wire [            SW:0] su_index;
    wire                    su_any;
    wire                    su_load = su_any && (!su_valid_reg || su_req_ready);
    wire                    su_fe = su_index[SW];
    wire [          SW-1:0] su_slot = su_index[SW-1:0];
    wire                    su_is_state = !su_fe && want_state[su_slot];
    wire                    su_grad_load = su_load && !su_fe && !su_is_state;
    wire                    su_state_load = su_load && su_is_state;

    lg_rr_arb #(
        .N    (NS + 1),
        .IDX_W(SW + 1)
    ) u_su_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (su_request),
        .advance    (su_load),
        .grant      (su_grant),
        .grant_index(su_index),
        .grant_valid(su_any)
    );

    assign fe_req_ready = su_load && su_fe;

    always @(posedge clk) begin
        if (!rst_n) begin
            su_valid_reg <= 1'b0;
        end else if (su_load) begin
            su_valid_reg <= 1'b1;
        end else if (su_req_ready) begin
            su_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (su_load) begin
            if (su_fe) begin
                su_addr_reg  <= fe_req_addr;
                su_beats_reg <= fe_req_beats;
                su_tag_reg   <= fe_req_tag;
                su_queue_reg <= fe_queue;
            end else if (su_is_state) begin
                su_addr_reg  <= {state_addr_reg[su_slot][`LG_ADDR_W-1:6], 6'd0};
                su_beats_reg <= 7'd1;
                su_tag_reg   <= {1'b0, su_slot, REQ_STATE};
                su_queue_reg <= job_reg[su_slot][`LG_JOB_W-1:1];
            end else begin
                su_addr_reg  <= {grad_addr_reg[su_slot][`LG_ADDR_W-1:6], 6'd0};
                su_beats_reg <= {3'd0, grad_next[su_slot]};
                su_tag_reg   <= {1'b0, su_slot, grad_req_reg[su_slot]};
                su_queue_reg <= job_reg[su_slot][`LG_JOB_W-1:1];
            end
        end
    end

    assign su_req_valid = su_valid_reg;
    assign su_req_addr  = su_addr_reg;
    assign su_req_beats = su_beats_reg;
    assign su_req_tag   = su_tag_reg;
    assign su_req_queue = su_queue_reg;

    // ------------------------------------------------------------------
    // Gradient beats and the state word to the data half

    wire [2:0] beat_count = grad_count_reg[beat_slot][beat_req*3+:3];
    wire [`LG_BEATS_W-1:0] beat_base = (beat_req == 4'd0) ? {`LG_BEATS_W{1'b0}} :
                                       ({beat_req, 3'b000} - {4'd0, grad_phase_reg[beat_slot]});
    wire beat_final = ((grad_recv_reg[beat_slot] + 1'b1) == grad_total_reg[beat_slot]);
    wire beat_forward = beat_grad && busy_reg[beat_slot] && !cancelled_reg[beat_slot];

    reg sd_grad_valid_reg;
    reg sd_grad_final_reg;
    reg [SW-1:0] sd_grad_slot_reg;
    reg [`LG_BEATS_W-1:0] sd_grad_beat_reg;
    reg [`LG_DATA_W-1:0] sd_grad_data_reg;
    reg sd_grad_done_reg;
    reg [SW-1:0] sd_grad_done_slot_reg;
    reg sd_state_valid_reg;
    reg [SW-1:0] sd_state_slot_reg;
    reg [31:0] sd_state_value_reg;

    wire [3:0] state_lane = state_addr_reg[beat_slot][5:2];

    always @(posedge clk) begin
        if (!rst_n) begin
            sd_grad_valid_reg  <= 1'b0;
            sd_grad_done_reg   <= 1'b0;
            sd_state_valid_reg <= 1'b0;
        end else begin
            sd_grad_valid_reg <= beat_forward;
            sd_grad_done_reg   <= sd_grad_valid_reg && sd_grad_final_reg && !cancelled_reg[sd_grad_slot_reg]
                                  && !err_reg[sd_grad_slot_reg];
            sd_state_valid_reg <= beat_state && busy_reg[beat_slot] && !cancelled_reg[beat_slot] && !beat_bad;
        end
    end

    always @(posedge clk) begin
        sd_grad_final_reg     <= beat_final && !beat_bad;
        sd_grad_slot_reg      <= beat_slot;
        sd_grad_beat_reg      <= beat_base + {4'd0, beat_count};
        sd_grad_data_reg      <= sr_data_reg;
        sd_grad_done_slot_reg <= sd_grad_slot_reg;
        sd_state_slot_reg     <= beat_slot;
        sd_state_value_reg    <= sr_data_reg[state_lane*32+:32];
    end

    assign sd_grad_valid      = sd_grad_valid_reg;
    assign sd_grad_slot       = sd_grad_slot_reg;
    assign sd_grad_beat       = sd_grad_beat_reg;
    assign sd_grad_data       = sd_grad_data_reg;
    assign sd_grad_done_valid = sd_grad_done_reg;
    assign sd_grad_done_slot  = sd_grad_done_slot_reg;
    assign sd_state_valid     = sd_state_valid_reg;
    assign sd_state_slot      = sd_state_slot_reg;
    assign sd_state_value     = sd_state_value_reg;

    // Slot start
    reg                 sd_start_valid_reg;
    reg [       SW-1:0] sd_start_slot_reg;
    reg [`LG_JOB_W-1:0] sd_start_job_reg;
    reg [          5:0] sd_start_grad_reg;
    reg [          5:0] sd_start_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sd_start_valid_reg <= 1'b0;
        end else begin
            sd_start_valid_reg <= alloc;
        end
    end

    always @(posedge clk) begin
        sd_start_slot_reg <= slot_pick;
        sd_start_job_reg  <= ix_job;
        sd_start_grad_reg <= ix_grad_addr[5:0];
        sd_start_row_reg  <= ix_row_addr[5:0];
    end

    assign sd_start_valid       = sd_start_valid_reg;
    assign sd_start_slot        = sd_start_slot_reg;
    assign sd_start_job         = sd_start_job_reg;
    assign sd_start_grad_offset = sd_start_grad_reg;
    assign sd_start_row_offset  = sd_start_row_reg;

    // ------------------------------------------------------------------
    // Row lookup

    reg                    ul_valid_reg;
    reg  [         SW-1:0] ul_slot_reg;
    reg  [  `LG_JOB_W-1:0] ul_job_reg;
    reg  [  `LG_KEY_W-1:0] ul_key_reg;
    reg  [`LG_BEATS_W-1:0] ul_beats_reg;

    wire [         NS-1:0] ul_grant;
    wire [         SW-1:0] ul_index;
    wire                   ul_any;
    wire                   ul_load = ul_any && (!ul_valid_reg || ul_ready);

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_ul_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (want_lookup),
        .advance    (ul_load),
        .grant      (ul_grant),
        .grant_index(ul_index),
        .grant_valid(ul_any)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            ul_valid_reg <= 1'b0;
        end else if (ul_load) begin
            ul_valid_reg <= 1'b1;
        end else if (ul_ready) begin
            ul_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (ul_load) begin
            ul_slot_reg  <= ul_index;
            ul_job_reg   <= job_reg[ul_index];
            ul_key_reg   <= key_reg[ul_index];
            ul_beats_reg <= row_beats_reg[ul_index];
        end
    end

    assign ul_valid                        = ul_valid_reg;
    assign ul_slot                         = ul_slot_reg;
    assign ul_job                          = ul_job_reg;
    assign {ul_table, ul_gen_slot, ul_row} = ul_key_reg;
    assign ul_beats                        = ul_beats_reg;

    // ------------------------------------------------------------------
    // Write-out

    wire [NS-1:0] wr_grant;
    wire [SW-1:0] wr_index;
    wire          wr_any;
    wire          wr_take;
    wire          sent_valid;
    wire [SW-1:0] sent_slot;
    wire          sent_final;
    wire          bdone_valid;
    wire [SW-1:0] bdone_slot;
    wire [   1:0] bdone_resp;

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_wr_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (want_write),
        .advance    (wr_take),
        .grant      (wr_grant),
        .grant_index(wr_index),
        .grant_valid(wr_any)
    );

    lg_update_write u_write (
        .clk            (clk),
        .rst_n          (rst_n),
        .req_valid      (wr_any),
        .req_ready      (wr_take),
        .req_slot       (wr_index),
        .req_addr       (row_addr_reg[wr_index]),
        .req_beats      (row_beats_reg[wr_index]),
        .req_state      (adagrad_reg[wr_index]),
        .req_state_addr (state_addr_reg[wr_index]),
        .req_state_value(state_val_reg[wr_index]),
        .sd_write_valid (sd_write_valid),
        .sd_write_ready (sd_write_ready),
        .sd_write_slot  (sd_write_slot),
        .dw_valid       (dw_valid),
        .dw_ready       (dw_ready),
        .dw_data        (dw_data),
        .dw_strb        (dw_strb),
        .dw_last        (dw_last),
        .uw_valid       (uw_valid),
        .uw_ready       (uw_ready),
        .uw_addr        (uw_addr),
        .uw_beats       (uw_beats),
        .uw_data        (uw_data),
        .uw_strb        (uw_strb),
        .uw_last        (uw_last),
        .uw_done_valid  (uw_done_valid),
        .uw_done_resp   (uw_done_resp),
        .sent_valid     (sent_valid),
        .sent_slot      (sent_slot),
        .sent_final     (sent_final),
        .bdone_valid    (bdone_valid),
        .bdone_slot     (bdone_slot),
        .bdone_resp     (bdone_resp)
    );

    // ------------------------------------------------------------------
    // Cache line invalidation

    reg                  uinv_valid_reg;
    reg  [       SW-1:0] uinv_uslot_reg;
    reg  [`LG_KEY_W-1:0] uinv_key_reg;

    wire [       NS-1:0] inv_grant;
    wire [       SW-1:0] inv_index;
    wire                 inv_any;
    wire                 inv_load = inv_any && (!uinv_valid_reg || uinv_ready);
    wire                 inv_take = uinv_valid_reg && uinv_ready;

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_inv_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (want_inv),
        .advance    (inv_load),
        .grant      (inv_grant),
        .grant_index(inv_index),
        .grant_valid(inv_any)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            uinv_valid_reg <= 1'b0;
        end else if (inv_load) begin
            uinv_valid_reg <= 1'b1;
        end else if (uinv_ready) begin
            uinv_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (inv_load) begin
            uinv_uslot_reg <= inv_index;
            uinv_key_reg   <= key_reg[inv_index];
        end
    end

    assign uinv_valid                        = uinv_valid_reg;
    assign {uinv_table, uinv_slot, uinv_row} = uinv_key_reg;

    // ------------------------------------------------------------------
    // Cancel and hazard release

    wire [NS-1:0] cancel_grant;
    wire [SW-1:0] cancel_index;
    wire          cancel_any;
    wire [NS-1:0] release_grant;
    wire [SW-1:0] release_index;
    wire          release_any;

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_cancel_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (want_cancel),
        .advance    (cancel_any),
        .grant      (cancel_grant),
        .grant_index(cancel_index),
        .grant_valid(cancel_any)
    );

    lg_rr_arb #(
        .N    (NS),
        .IDX_W(SW)
    ) u_release_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (want_release),
        .advance    (release_any),
        .grant      (release_grant),
        .grant_index(release_index),
        .grant_valid(release_any)
    );

    reg          sd_cancel_valid_reg;
    reg [SW-1:0] sd_cancel_slot_reg;
    reg          haz_release_valid_reg;
    reg [SW-1:0] haz_release_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sd_cancel_valid_reg   <= 1'b0;
            haz_release_valid_reg <= 1'b0;
        end else begin
            sd_cancel_valid_reg   <= cancel_any;
            haz_release_valid_reg <= release_any;
        end
    end

    always @(posedge clk) begin
        sd_cancel_slot_reg   <= cancel_index;
        haz_release_slot_reg <= release_index;
    end

    assign sd_cancel_valid   = sd_cancel_valid_reg;
    assign sd_cancel_slot    = sd_cancel_slot_reg;
    assign haz_release_valid = haz_release_valid_reg;
    assign haz_release_slot  = haz_release_slot_reg;

    // ------------------------------------------------------------------
    // Slot state

    wire cv_take = cv_valid && cv_update && cv_ready_update;

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_slot
            localparam [SW-1:0] ID = g;

            wire alloc_hit = alloc && (slot_pick == ID);
            wire end_hit = end_go && (end_index == ID);
            wire grad_issue = su_grad_load && (su_slot == ID);
            wire state_issue = su_state_load && (su_slot == ID);
            wire grad_hit = beat_grad && (beat_slot == ID);
            wire state_hit = beat_state && (beat_slot == ID);
            wire step_hit = ds_step_valid && (ds_step_slot == ID);
            wire done_hit = ds_done_valid && (ds_done_slot == ID);
            wire lookup_hit = ul_load && (ul_index == ID);
            wire take_hit = haz_take_valid && (haz_take_slot == ID);
            wire cv_hit = cv_take && (cv_uslot == ID) && (cv_last || cv_end);
            wire row_failed = cv_take && (cv_uslot == ID) && cv_end;
            wire write_hit = wr_take && (wr_index == ID);
            wire sent_hit = sent_valid && (sent_slot == ID);
            wire bdone_hit = bdone_valid && (bdone_slot == ID);
            wire inv_load_hit = inv_load && (inv_index == ID);
            wire inv_take_hit = inv_take && (uinv_uslot_reg == ID);
            wire cancel_hit = cancel_any && (cancel_index == ID);
            wire release_hit = release_any && (release_index == ID);
            wire abort_hit = busy_reg[g] && ((abort_valid && abort_mask[job_reg[g][`LG_JOB_W-1:1]]) ||
                abort_active[job_reg[g][`LG_JOB_W-1:1]]);
            wire grad_failed = grad_hit && beat_bad;
            wire state_failed = state_hit && beat_bad;
            wire new_error = (grad_failed || state_failed || row_failed) && !cancelled_reg[g] && !aborted_reg[g];

            always @(posedge clk) begin
                if (!rst_n) begin
                    busy_reg[g]          <= 1'b0;
                    released_reg[g]      <= 1'b0;
                    cancelled_reg[g]     <= 1'b0;
                    err_reg[g]           <= 1'b0;
                    aborted_reg[g]       <= 1'b0;
                    werr_reg[g]          <= 1'b0;
                    stepped_reg[g]       <= 1'b0;
                    state_sent_reg[g]    <= 1'b0;
                    state_out_reg[g]     <= 1'b0;
                    lookup_sent_reg[g]   <= 1'b0;
                    taken_reg[g]         <= 1'b0;
                    delivered_reg[g]     <= 1'b0;
                    computed_reg[g]      <= 1'b0;
                    write_started_reg[g] <= 1'b0;
                    write_sent_reg[g]    <= 1'b0;
                    inv_sent_reg[g]      <= 1'b0;
                    inv_done_reg[g]      <= 1'b0;
                    grad_out_reg[g]      <= 4'd0;
                    bursts_out_reg[g]    <= 2'd0;
                    grad_left_reg[g]     <= {`LG_BEATS_W{1'b0}};
                    dep_reg[g]           <= {NS{1'b0}};
                end else if (alloc_hit) begin
                    busy_reg[g]          <= 1'b1;
                    released_reg[g]      <= 1'b0;
                    cancelled_reg[g]     <= 1'b0;
                    err_reg[g]           <= 1'b0;
                    aborted_reg[g]       <= 1'b0;
                    werr_reg[g]          <= 1'b0;
                    stepped_reg[g]       <= 1'b0;
                    state_sent_reg[g]    <= 1'b0;
                    state_out_reg[g]     <= 1'b0;
                    lookup_sent_reg[g]   <= 1'b0;
                    taken_reg[g]         <= 1'b0;
                    delivered_reg[g]     <= 1'b0;
                    computed_reg[g]      <= 1'b0;
                    write_started_reg[g] <= 1'b0;
                    write_sent_reg[g]    <= 1'b0;
                    inv_sent_reg[g]      <= 1'b0;
                    inv_done_reg[g]      <= 1'b0;
                    grad_out_reg[g]      <= 4'd0;
                    bursts_out_reg[g]    <= 2'd0;
                    grad_left_reg[g]     <= ix_grad_beats;
                    dep_reg[g]           <= key_match;
                end else begin
                    if (end_hit) begin
                        busy_reg[g] <= 1'b0;
                    end
                    if (release_hit) begin
                        released_reg[g] <= 1'b1;
                    end
                    if (cancel_hit) begin
                        cancelled_reg[g] <= 1'b1;
                    end
                    if (new_error && !err_reg[g]) begin
                        err_reg[g] <= 1'b1;
                    end
                    if (abort_hit) begin
                        aborted_reg[g] <= 1'b1;
                    end
                    if (bdone_hit && bdone_resp[1]) begin
                        werr_reg[g] <= 1'b1;
                    end
                    if (step_hit && !cancelled_reg[g]) begin
                        stepped_reg[g] <= 1'b1;
                    end
                    if (state_issue) begin
                        state_sent_reg[g] <= 1'b1;
                        state_out_reg[g]  <= 1'b1;
                    end else if (state_hit) begin
                        state_out_reg[g] <= 1'b0;
                    end
                    if (lookup_hit) begin
                        lookup_sent_reg[g] <= 1'b1;
                    end
                    if (take_hit) begin
                        taken_reg[g] <= 1'b1;
                    end
                    if (cv_hit) begin
                        delivered_reg[g] <= 1'b1;
                    end
                    if (done_hit && !cancelled_reg[g]) begin
                        computed_reg[g] <= 1'b1;
                    end
                    if (write_hit) begin
                        write_started_reg[g] <= 1'b1;
                    end
                    if (sent_hit && sent_final) begin
                        write_sent_reg[g] <= 1'b1;
                    end
                    if (inv_load_hit) begin
                        inv_sent_reg[g] <= 1'b1;
                    end
                    if (inv_take_hit) begin
                        inv_done_reg[g] <= 1'b1;
                    end
                    grad_out_reg[g] <= grad_out_reg[g] + {3'd0, grad_issue} - {3'd0, grad_hit && sr_last_reg};
                    bursts_out_reg[g] <= bursts_out_reg[g] + {1'b0, sent_hit} - {1'b0, bdone_hit};
                    if (grad_issue) begin
                        grad_left_reg[g] <= grad_left_reg[g] - {3'd0, grad_next[g]};
                    end
                    dep_reg[g] <= dep_reg[g] & live;
                end
            end

            always @(posedge clk) begin
                if (alloc_hit) begin
                    ctx_reg[g]        <= ix_ctx;
                    job_reg[g]        <= ix_job;
                    pos_reg[g]        <= ix_pos;
                    key_reg[g]        <= ix_key;
                    row_addr_reg[g]   <= ix_row_addr;
                    state_addr_reg[g] <= ix_state_addr;
                    grad_addr_reg[g]  <= {ix_grad_addr[`LG_ADDR_W-1:6], 6'd0};
                    grad_phase_reg[g] <= ix_grad_addr[8:6];
                    grad_req_reg[g]   <= 4'd0;
                    grad_total_reg[g] <= ix_grad_beats;
                    grad_recv_reg[g]  <= {`LG_BEATS_W{1'b0}};
                    grad_count_reg[g] <= 27'd0;
                    row_beats_reg[g]  <= ix_row_beats;
                    adagrad_reg[g]    <= ix_adagrad;
                end else begin
                    if (grad_issue) begin
                        grad_addr_reg[g] <= {grad_addr_reg[g][`LG_ADDR_W-1:9] + 1'b1, 9'd0};
                        grad_req_reg[g]  <= grad_req_reg[g] + 4'd1;
                    end
                    if (grad_hit) begin
                        grad_recv_reg[g]                 <= grad_recv_reg[g] + 1'b1;
                        grad_count_reg[g][beat_req*3+:3] <= beat_count + 3'd1;
                    end
                end
                if (new_error && !err_reg[g]) begin
                    err_cause_reg[g] <= (grad_failed) ? `LG_EC_INDEX_READ : `LG_EC_ROW_READ;
                    err_resp_reg[g]  <= row_failed ? cv_resp : sr_resp_reg;
                end
                if (bdone_hit && bdone_resp[1] && !werr_reg[g]) begin
                    wresp_reg[g] <= bdone_resp;
                end
                if (done_hit) begin
                    state_val_reg[g] <= ds_done_state;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------
    // Queues held by the unit

    reg [`LG_NUM_QUEUES-1:0] slot_q_busy;

    always @(*) begin
        slot_q_busy = {`LG_NUM_QUEUES{1'b0}};
        for (i = 0; i < NS; i = i + 1) begin
            if (busy_reg[i]) begin
                slot_q_busy[job_reg[i][`LG_JOB_W-1:1]] = 1'b1;
            end
        end
        if (fe_busy) begin
            slot_q_busy[fe_queue] = 1'b1;
        end
    end

    assign update_q_busy = slot_q_busy | ctx_q_busy;

    wire unused_bits = |{su_grant, ul_grant, wr_grant, inv_grant, cancel_grant, release_grant, end_grant};

endmodule
