`include "lg_defines.vh"

// Control half of the update unit. Indices from the front end are taken in
// order into eight update slots (lg_update_slots), and each slot reads its
// gradient row (and for row-wise Adagrad its state word), makes its one
// tracker lookup, writes the row and the state, invalidates the cache line and
// releases its write hazard. This module holds the arbiters and the output
// registers that the slots share.
module lg_update_ctl #(
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       jctx_valid,
    input  wire [          JOB_W-1:0] jctx_job,
    input  wire [       `LG_XU_W-1:0] jctx_info,
    input  wire [       NUM_JOBS-1:0] job_valid,
    input  wire                       abort_valid,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_active,
    output wire [ `LG_NUM_QUEUES-1:0] update_q_busy,
    // Write hazards
    input  wire                       haz_take_valid,
    input  wire [    `LG_USLOT_W-1:0] haz_take_slot,
    input  wire [ `LG_NUM_USLOTS-1:0] haz_write_ok,
    output wire                       haz_release_valid,
    output wire [    `LG_USLOT_W-1:0] haz_release_slot,
    // Jobs
    input  wire                       ujob_valid,
    output wire                       ujob_ready,
    input  wire [          JOB_W-1:0] ujob_job,
    output wire                       ujob_done_valid,
    output wire [          JOB_W-1:0] ujob_done_job,
    output wire [                7:0] ujob_done_status,
    output wire [`LG_UPD_COUNT_W-1:0] ujob_done_count,
    output wire [`LG_UPD_COUNT_W-1:0] ujob_done_errors,
    // Stream reads
    output wire                       su_req_valid,
    input  wire                       su_req_ready,
    output wire [     `LG_ADDR_W-1:0] su_req_addr,
    output wire [    `LG_BEATS_W-1:0] su_req_beats,
    output wire [   `LG_SR_TAG_W-1:0] su_req_tag,
    output wire [    `LG_QUEUE_W-1:0] su_req_queue,
    input  wire                       sr_valid,
    input  wire [`LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [   `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [     `LG_DATA_W-1:0] sr_data,
    input  wire [                1:0] sr_resp,
    input  wire                       sr_last,
    // Row lookup
    output wire                       ul_valid,
    input  wire                       ul_ready,
    output wire [    `LG_USLOT_W-1:0] ul_slot,
    output wire [          JOB_W-1:0] ul_job,
    output wire [    `LG_TABLE_W-1:0] ul_table,
    output wire                       ul_gen_slot,
    output wire [      `LG_ROW_W-1:0] ul_row,
    output wire [    `LG_BEATS_W-1:0] ul_beats,
    // Row delivery, watched
    input  wire                       cv_valid,
    input  wire                       cv_update,
    input  wire [    `LG_USLOT_W-1:0] cv_uslot,
    input  wire                       cv_last,
    input  wire                       cv_end,
    input  wire [                1:0] cv_resp,
    input  wire                       cv_ready_update,
    // Writes
    output wire                       uw_valid,
    input  wire                       uw_ready,
    output wire [     `LG_ADDR_W-1:0] uw_addr,
    output wire [    `LG_BEATS_W-1:0] uw_beats,
    output wire [     `LG_DATA_W-1:0] uw_data,
    output wire [     `LG_STRB_W-1:0] uw_strb,
    output wire                       uw_last,
    input  wire                       uw_done_valid,
    input  wire [                1:0] uw_done_resp,
    output wire                       uinv_valid,
    input  wire                       uinv_ready,
    output wire [    `LG_TABLE_W-1:0] uinv_table,
    output wire                       uinv_slot,
    output wire [      `LG_ROW_W-1:0] uinv_row,
    // Error records
    output wire                       ue_valid,
    input  wire                       ue_ready,
    output wire [          JOB_W-1:0] ue_job,
    output wire [      `LG_POS_W-1:0] ue_pos,
    output wire [       `LG_EC_W-1:0] ue_cause,
    output wire [                1:0] ue_resp,
    input  wire                       ue_done_valid,
    input  wire [                1:0] ue_done_resp,
    // Data half
    output wire                       sd_start_valid,
    output wire [    `LG_USLOT_W-1:0] sd_start_slot,
    output wire [          JOB_W-1:0] sd_start_job,
    output wire [                5:0] sd_start_grad_offset,
    output wire [                5:0] sd_start_row_offset,
    output wire                       sd_grad_valid,
    output wire [    `LG_USLOT_W-1:0] sd_grad_slot,
    output wire [    `LG_BEATS_W-1:0] sd_grad_beat,
    output wire [     `LG_DATA_W-1:0] sd_grad_data,
    output wire                       sd_grad_done_valid,
    output wire [    `LG_USLOT_W-1:0] sd_grad_done_slot,
    output wire                       sd_state_valid,
    output wire [    `LG_USLOT_W-1:0] sd_state_slot,
    output wire [               31:0] sd_state_value,
    input  wire                       ds_step_valid,
    input  wire [    `LG_USLOT_W-1:0] ds_step_slot,
    input  wire                       ds_done_valid,
    input  wire [    `LG_USLOT_W-1:0] ds_done_slot,
    input  wire [               31:0] ds_done_state,
    output wire                       sd_write_valid,
    input  wire                       sd_write_ready,
    output wire [    `LG_USLOT_W-1:0] sd_write_slot,
    input  wire                       dw_valid,
    output wire                       dw_ready,
    input  wire [     `LG_DATA_W-1:0] dw_data,
    input  wire [     `LG_STRB_W-1:0] dw_strb,
    input  wire                       dw_last,
    output wire                       sd_cancel_valid,
    output wire [    `LG_USLOT_W-1:0] sd_cancel_slot
);

    localparam NS = `LG_NUM_USLOTS;
    localparam SW = `LG_USLOT_W;

    // Front end entry kinds
    localparam [1:0] KIND_ROW = 2'd0;
    localparam [1:0] KIND_SKIP = 2'd1;
    localparam [1:0] KIND_RECORD = 2'd2;
    localparam [1:0] KIND_END = 2'd3;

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
    wire [         JOB_W-1:0] ix_job;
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
    wire [   `LG_QUEUE_W-1:0] ujob_queue;
    wire                      ujob_aborting;
    wire                      job_cancel;
    wire                      fe_take;

    // Job intake. A job of an aborting queue is taken at once and ended
    // without a context, because the front end may be walking another job for
    // far longer than the abort may last.
    assign ujob_queue    = ujob_job[JOB_W-1:1];
    assign ujob_aborting = abort_active[ujob_queue] || (abort_valid && abort_mask[ujob_queue]);
    assign job_cancel    = ujob_valid && ujob_aborting;
    assign ujob_ready    = fe_take || job_cancel;

    lg_update_index #(
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_index (
        .clk          (clk),
        .rst_n        (rst_n),
        .jctx_valid   (jctx_valid),
        .jctx_job     (jctx_job),
        .jctx_info    (jctx_info),
        .job_valid    (job_valid),
        .abort_valid  (abort_valid),
        .abort_mask   (abort_mask),
        .abort_active (abort_active),
        .ujob_valid   (ujob_valid && !ujob_aborting),
        .ujob_ready   (fe_take),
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

    // Slot table outputs
    wire slot_free;
    wire [SW-1:0] slot_pick;
    wire [NS-1:0] want_grad;
    wire [NS-1:0] want_state;
    wire [NS-1:0] want_lookup;
    wire [NS-1:0] want_write;
    wire [NS-1:0] want_inv;
    wire [NS-1:0] want_cancel;
    wire [NS-1:0] want_release;
    wire [`LG_ADDR_W-1:0] su_slot_addr;
    wire [`LG_BEATS_W-1:0] su_slot_beats;
    wire [`LG_SR_TAG_W-1:0] su_slot_tag;
    wire [`LG_QUEUE_W-1:0] su_slot_queue;
    wire [JOB_W-1:0] lookup_job;
    wire [`LG_KEY_W-1:0] lookup_key;
    wire [`LG_BEATS_W-1:0] lookup_beats;
    wire [`LG_ADDR_W-1:0] write_addr;
    wire [`LG_BEATS_W-1:0] write_beats;
    wire write_state;
    wire [`LG_ADDR_W-1:0] write_state_addr;
    wire [31:0] write_state_value;
    wire [`LG_KEY_W-1:0] inv_key;
    wire [1:0] end_ctx;
    wire [JOB_W-1:0] end_job;
    wire [`LG_POS_W-1:0] end_pos;
    wire [`LG_EC_W-1:0] end_cause;
    wire [1:0] end_resp;
    wire [`LG_NUM_QUEUES-1:0] slot_q_busy;

    // Front end head
    wire head_dropped = ctx_aborted[ix_ctx] || abort_active[ix_job[JOB_W-1:1]] ||
        (abort_valid && abort_mask[ix_job[JOB_W-1:1]]);
    wire head_row = ix_valid && (ix_kind == KIND_ROW) && !head_dropped;
    wire head_record = ix_valid && (ix_kind == KIND_RECORD) && !head_dropped;

    wire alloc = head_row && slot_free;

    // Slot ends and records
    wire [NS-1:0] end_request;
    wire [NS-1:0] end_record;
    wire [NS-1:0] end_grant;
    wire [SW-1:0] end_index;
    wire end_any;
    wire rec_ready;
    wire end_needs_record = end_record[end_index];
    wire end_go = end_any && (!end_needs_record || rec_ready);
    wire fe_record_go = head_record && !(end_any && end_needs_record) && rec_ready;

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

    lg_update_jobs #(
        .JOB_W(JOB_W)
    ) u_jobs (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort_valid     (abort_valid),
        .abort_mask      (abort_mask),
        .abort_active    (abort_active),
        .alloc_valid     (fe_take),
        .alloc_job       (ujob_job),
        .cancel_valid    (job_cancel),
        .free_any        (ctx_free),
        .free_id         (ctx_free_id),
        .ctx_aborted     (ctx_aborted),
        .ctx_q_busy      (ctx_q_busy),
        .fe_row_valid    (alloc),
        .fe_skip_valid   (ix_valid && (ix_kind == KIND_SKIP) && !head_dropped),
        .fe_end_valid    (ix_valid && (ix_kind == KIND_END)),
        .fe_ctx          (ix_ctx),
        .applied_valid   (end_go && !end_needs_record),
        .applied_ctx     (end_ctx),
        .rec_valid       (rec_from_slot || head_record),
        .rec_ready       (rec_ready),
        .rec_new         (!rec_from_slot),
        .rec_ctx         (rec_from_slot ? end_ctx : ix_ctx),
        .rec_job         (rec_from_slot ? end_job : ix_job),
        .rec_pos         (rec_from_slot ? end_pos : ix_pos),
        .rec_cause       (rec_from_slot ? end_cause : ix_cause),
        .rec_resp        (rec_from_slot ? end_resp : ix_resp),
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
            end else begin
                su_addr_reg  <= su_slot_addr;
                su_beats_reg <= su_slot_beats;
                su_tag_reg   <= su_slot_tag;
                su_queue_reg <= su_slot_queue;
            end
        end
    end

    assign su_req_valid = su_valid_reg;
    assign su_req_addr  = su_addr_reg;
    assign su_req_beats = su_beats_reg;
    assign su_req_tag   = su_tag_reg;
    assign su_req_queue = su_queue_reg;


    // ------------------------------------------------------------------
    // Row lookup

    reg                    ul_valid_reg;
    reg  [         SW-1:0] ul_slot_reg;
    reg  [      JOB_W-1:0] ul_job_reg;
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
            ul_job_reg   <= lookup_job;
            ul_key_reg   <= lookup_key;
            ul_beats_reg <= lookup_beats;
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
        .req_addr       (write_addr),
        .req_beats      (write_beats),
        .req_state      (write_state),
        .req_state_addr (write_state_addr),
        .req_state_value(write_state_value),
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
            uinv_key_reg   <= inv_key;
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
    // Slot table

    lg_update_slots #(
        .JOB_W(JOB_W)
    ) u_slots (
        .clk                 (clk),
        .rst_n               (rst_n),
        .abort_valid         (abort_valid),
        .abort_mask          (abort_mask),
        .abort_active        (abort_active),
        .slot_q_busy         (slot_q_busy),
        .alloc               (alloc),
        .ix_ctx              (ix_ctx),
        .ix_job              (ix_job),
        .ix_pos              (ix_pos),
        .ix_key              (ix_key),
        .ix_row_addr         (ix_row_addr),
        .ix_grad_addr        (ix_grad_addr),
        .ix_state_addr       (ix_state_addr),
        .ix_row_beats        (ix_row_beats),
        .ix_grad_beats       (ix_grad_beats),
        .ix_adagrad          (ix_adagrad),
        .slot_free           (slot_free),
        .slot_pick           (slot_pick),
        .want_grad           (want_grad),
        .want_state          (want_state),
        .su_grad_load        (su_grad_load),
        .su_state_load       (su_state_load),
        .su_slot             (su_slot),
        .su_slot_addr        (su_slot_addr),
        .su_slot_beats       (su_slot_beats),
        .su_slot_tag         (su_slot_tag),
        .su_slot_queue       (su_slot_queue),
        .beat_valid          (slot_beat),
        .beat_tag            (sr_tag_reg[`LG_SR_TAG_W-2:0]),
        .beat_data           (sr_data_reg),
        .beat_resp           (sr_resp_reg),
        .beat_last           (sr_last_reg),
        .want_lookup         (want_lookup),
        .ul_load             (ul_load),
        .ul_index            (ul_index),
        .lookup_job          (lookup_job),
        .lookup_key          (lookup_key),
        .lookup_beats        (lookup_beats),
        .haz_take_valid      (haz_take_valid),
        .haz_take_slot       (haz_take_slot),
        .haz_write_ok        (haz_write_ok),
        .cv_take             (cv_valid && cv_update && cv_ready_update),
        .cv_uslot            (cv_uslot),
        .cv_last             (cv_last),
        .cv_end              (cv_end),
        .cv_resp             (cv_resp),
        .want_write          (want_write),
        .wr_take             (wr_take),
        .wr_index            (wr_index),
        .write_addr          (write_addr),
        .write_beats         (write_beats),
        .write_state         (write_state),
        .write_state_addr    (write_state_addr),
        .write_state_value   (write_state_value),
        .sent_valid          (sent_valid),
        .sent_slot           (sent_slot),
        .sent_final          (sent_final),
        .bdone_valid         (bdone_valid),
        .bdone_slot          (bdone_slot),
        .bdone_resp          (bdone_resp),
        .want_inv            (want_inv),
        .inv_load            (inv_load),
        .inv_index           (inv_index),
        .inv_take            (inv_take),
        .inv_take_slot       (uinv_uslot_reg),
        .inv_key             (inv_key),
        .want_cancel         (want_cancel),
        .want_release        (want_release),
        .cancel_any          (cancel_any),
        .cancel_index        (cancel_index),
        .release_any         (release_any),
        .release_index       (release_index),
        .end_request         (end_request),
        .end_record          (end_record),
        .end_go              (end_go),
        .end_index           (end_index),
        .end_ctx             (end_ctx),
        .end_job             (end_job),
        .end_pos             (end_pos),
        .end_cause           (end_cause),
        .end_resp            (end_resp),
        .sd_start_valid      (sd_start_valid),
        .sd_start_slot       (sd_start_slot),
        .sd_start_job        (sd_start_job),
        .sd_start_grad_offset(sd_start_grad_offset),
        .sd_start_row_offset (sd_start_row_offset),
        .sd_grad_valid       (sd_grad_valid),
        .sd_grad_slot        (sd_grad_slot),
        .sd_grad_beat        (sd_grad_beat),
        .sd_grad_data        (sd_grad_data),
        .sd_grad_done_valid  (sd_grad_done_valid),
        .sd_grad_done_slot   (sd_grad_done_slot),
        .sd_state_valid      (sd_state_valid),
        .sd_state_slot       (sd_state_slot),
        .sd_state_value      (sd_state_value),
        .ds_step_valid       (ds_step_valid),
        .ds_step_slot        (ds_step_slot),
        .ds_done_valid       (ds_done_valid),
        .ds_done_slot        (ds_done_slot),
        .ds_done_state       (ds_done_state)
    );

    // ------------------------------------------------------------------
    // Queues held by the unit

    reg [`LG_NUM_QUEUES-1:0] fe_q_busy;

    always @(*) begin
        fe_q_busy = {`LG_NUM_QUEUES{1'b0}};
        if (fe_busy) begin
            fe_q_busy[fe_queue] = 1'b1;
        end
    end

    assign update_q_busy = slot_q_busy | fe_q_busy | ctx_q_busy;

    // slot_pick is read by the bound checker only
    wire unused_bits = |{su_grant, ul_grant, wr_grant, inv_grant, cancel_grant, release_grant, end_grant, slot_pick};

endmodule
