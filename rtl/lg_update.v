`include "lg_defines.vh"

// Update unit: the control half runs jobs, slots, reads, lookups and
// writes, and the data half computes each row.
module lg_update (

    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                abort_valid,
    input  wire [          `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [          `LG_NUM_QUEUES-1:0] update_q_busy,
    input  wire [          `LG_NUM_USLOTS-1:0] haz_valid,
    input  wire [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    input  wire                                haz_take_valid,
    input  wire [             `LG_USLOT_W-1:0] haz_take_slot,
    input  wire [               `LG_KEY_W-1:0] haz_take_key,
    input  wire [          `LG_NUM_USLOTS-1:0] haz_write_ok,
    output wire                                haz_release_valid,
    output wire [             `LG_USLOT_W-1:0] haz_release_slot,
    input  wire [   `LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    output wire                                upd_present,
    input  wire                                ujob_valid,
    output wire                                ujob_ready,
    input  wire [               `LG_JOB_W-1:0] ujob_job,
    output wire                                ujob_done_valid,
    output wire [               `LG_JOB_W-1:0] ujob_done_job,
    output wire [                         7:0] ujob_done_status,
    output wire [         `LG_UPD_COUNT_W-1:0] ujob_done_count,
    output wire [         `LG_UPD_COUNT_W-1:0] ujob_done_errors,
    output wire                                su_req_valid,
    input  wire                                su_req_ready,
    output wire [              `LG_ADDR_W-1:0] su_req_addr,
    output wire [             `LG_BEATS_W-1:0] su_req_beats,
    output wire [            `LG_SR_TAG_W-1:0] su_req_tag,
    output wire [             `LG_QUEUE_W-1:0] su_req_queue,
    input  wire                                sr_valid,
    input  wire [         `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [            `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [              `LG_DATA_W-1:0] sr_data,
    input  wire [                         1:0] sr_resp,
    input  wire                                sr_last,
    output wire                                ul_valid,
    input  wire                                ul_ready,
    output wire [             `LG_USLOT_W-1:0] ul_slot,
    output wire [               `LG_JOB_W-1:0] ul_job,
    output wire [             `LG_TABLE_W-1:0] ul_table,
    output wire                                ul_gen_slot,
    output wire [               `LG_ROW_W-1:0] ul_row,
    output wire [             `LG_BEATS_W-1:0] ul_beats,
    input  wire                                cv_valid,
    input  wire [              `LG_LANE_W-1:0] cv_lane,
    input  wire [               `LG_JOB_W-1:0] cv_job,
    input  wire                                cv_update,
    input  wire [             `LG_USLOT_W-1:0] cv_uslot,
    input  wire [             `LG_GROUP_W-1:0] cv_group,
    input  wire [               `LG_LANES-1:0] cv_mask,
    input  wire                                cv_first,
    input  wire                                cv_last,
    input  wire [         `LG_LANE_DATA_W-1:0] cv_data,
    input  wire [                        31:0] cv_weight,
    input  wire                                cv_end,
    input  wire [            `LG_BAGLEN_W-1:0] cv_count,
    input  wire [                `LG_EC_W-1:0] cv_cause,
    input  wire [                         1:0] cv_resp,
    input  wire [               `LG_POS_W-1:0] cv_pos,
    output wire                                cv_ready_update,
    output wire                                uw_valid,
    input  wire                                uw_ready,
    output wire [              `LG_ADDR_W-1:0] uw_addr,
    output wire [             `LG_BEATS_W-1:0] uw_beats,
    output wire [              `LG_DATA_W-1:0] uw_data,
    output wire [              `LG_STRB_W-1:0] uw_strb,
    output wire                                uw_last,
    input  wire                                uw_done_valid,
    input  wire [                         1:0] uw_done_resp,
    output wire                                uinv_valid,
    input  wire                                uinv_ready,
    output wire [             `LG_TABLE_W-1:0] uinv_table,
    output wire                                uinv_slot,
    output wire [               `LG_ROW_W-1:0] uinv_row,
    output wire                                ue_valid,
    input  wire                                ue_ready,
    output wire [               `LG_JOB_W-1:0] ue_job,
    output wire [               `LG_POS_W-1:0] ue_pos,
    output wire [                `LG_EC_W-1:0] ue_cause,
    output wire [                         1:0] ue_resp,
    input  wire                                ue_done_valid,
    input  wire [                         1:0] ue_done_resp
);

    // Control half to data half
    wire                   sd_start_valid;
    wire [`LG_USLOT_W-1:0] sd_start_slot;
    wire [  `LG_JOB_W-1:0] sd_start_job;
    wire [            5:0] sd_start_grad_offset;
    wire [            5:0] sd_start_row_offset;
    wire                   sd_grad_valid;
    wire [`LG_USLOT_W-1:0] sd_grad_slot;
    wire [`LG_BEATS_W-1:0] sd_grad_beat;
    wire [ `LG_DATA_W-1:0] sd_grad_data;
    wire                   sd_grad_done_valid;
    wire [`LG_USLOT_W-1:0] sd_grad_done_slot;
    wire                   sd_state_valid;
    wire [`LG_USLOT_W-1:0] sd_state_slot;
    wire [           31:0] sd_state_value;
    wire                   ds_step_valid;
    wire [`LG_USLOT_W-1:0] ds_step_slot;
    wire                   ds_done_valid;
    wire [`LG_USLOT_W-1:0] ds_done_slot;
    wire [           31:0] ds_done_state;
    wire                   sd_write_valid;
    wire                   sd_write_ready;
    wire [`LG_USLOT_W-1:0] sd_write_slot;
    wire                   dw_valid;
    wire                   dw_ready;
    wire [ `LG_DATA_W-1:0] dw_data;
    wire [ `LG_STRB_W-1:0] dw_strb;
    wire                   dw_last;
    wire                   sd_cancel_valid;
    wire [`LG_USLOT_W-1:0] sd_cancel_slot;

    assign upd_present = 1'b1;

    lg_update_ctl u_ctl (
        .clk                 (clk),
        .rst_n               (rst_n),
        .job_info            (job_info),
        .abort_valid         (abort_valid),
        .abort_mask          (abort_mask),
        .update_q_busy       (update_q_busy),
        .haz_take_valid      (haz_take_valid),
        .haz_take_slot       (haz_take_slot),
        .haz_write_ok        (haz_write_ok),
        .haz_release_valid   (haz_release_valid),
        .haz_release_slot    (haz_release_slot),
        .ujob_valid          (ujob_valid),
        .ujob_ready          (ujob_ready),
        .ujob_job            (ujob_job),
        .ujob_done_valid     (ujob_done_valid),
        .ujob_done_job       (ujob_done_job),
        .ujob_done_status    (ujob_done_status),
        .ujob_done_count     (ujob_done_count),
        .ujob_done_errors    (ujob_done_errors),
        .su_req_valid        (su_req_valid),
        .su_req_ready        (su_req_ready),
        .su_req_addr         (su_req_addr),
        .su_req_beats        (su_req_beats),
        .su_req_tag          (su_req_tag),
        .su_req_queue        (su_req_queue),
        .sr_valid            (sr_valid),
        .sr_client           (sr_client),
        .sr_tag              (sr_tag),
        .sr_data             (sr_data),
        .sr_resp             (sr_resp),
        .sr_last             (sr_last),
        .ul_valid            (ul_valid),
        .ul_ready            (ul_ready),
        .ul_slot             (ul_slot),
        .ul_job              (ul_job),
        .ul_table            (ul_table),
        .ul_gen_slot         (ul_gen_slot),
        .ul_row              (ul_row),
        .ul_beats            (ul_beats),
        .cv_valid            (cv_valid),
        .cv_update           (cv_update),
        .cv_uslot            (cv_uslot),
        .cv_last             (cv_last),
        .cv_end              (cv_end),
        .cv_resp             (cv_resp),
        .cv_ready_update     (cv_ready_update),
        .uw_valid            (uw_valid),
        .uw_ready            (uw_ready),
        .uw_addr             (uw_addr),
        .uw_beats            (uw_beats),
        .uw_data             (uw_data),
        .uw_strb             (uw_strb),
        .uw_last             (uw_last),
        .uw_done_valid       (uw_done_valid),
        .uw_done_resp        (uw_done_resp),
        .uinv_valid          (uinv_valid),
        .uinv_ready          (uinv_ready),
        .uinv_table          (uinv_table),
        .uinv_slot           (uinv_slot),
        .uinv_row            (uinv_row),
        .ue_valid            (ue_valid),
        .ue_ready            (ue_ready),
        .ue_job              (ue_job),
        .ue_pos              (ue_pos),
        .ue_cause            (ue_cause),
        .ue_resp             (ue_resp),
        .ue_done_valid       (ue_done_valid),
        .ue_done_resp        (ue_done_resp),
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
        .ds_done_state       (ds_done_state),
        .sd_write_valid      (sd_write_valid),
        .sd_write_ready      (sd_write_ready),
        .sd_write_slot       (sd_write_slot),
        .dw_valid            (dw_valid),
        .dw_ready            (dw_ready),
        .dw_data             (dw_data),
        .dw_strb             (dw_strb),
        .dw_last             (dw_last),
        .sd_cancel_valid     (sd_cancel_valid),
        .sd_cancel_slot      (sd_cancel_slot)
    );

    lg_update_data u_data (
        .clk                 (clk),
        .rst_n               (rst_n),
        .job_info            (job_info),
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
        .cv_valid            (cv_valid),
        .cv_update           (cv_update),
        .cv_uslot            (cv_uslot),
        .cv_group            (cv_group),
        .cv_mask             (cv_mask),
        .cv_first            (cv_first),
        .cv_last             (cv_last),
        .cv_data             (cv_data),
        .cv_end              (cv_end),
        .cv_ready_update     (cv_ready_update),
        .ds_done_valid       (ds_done_valid),
        .ds_done_slot        (ds_done_slot),
        .ds_done_state       (ds_done_state),
        .sd_write_valid      (sd_write_valid),
        .sd_write_ready      (sd_write_ready),
        .sd_write_slot       (sd_write_slot),
        .dw_valid            (dw_valid),
        .dw_ready            (dw_ready),
        .dw_data             (dw_data),
        .dw_strb             (dw_strb),
        .dw_last             (dw_last),
        .sd_cancel_valid     (sd_cancel_valid),
        .sd_cancel_slot      (sd_cancel_slot)
    );

    // The hazard table is read by the tracker, and the chunk's lane, job,
    // weight, count, cause and position matter to lg_reduce only
    wire unused_inputs = |{haz_valid, haz_key, haz_take_key, cv_lane, cv_job, cv_weight, cv_count, cv_cause, cv_pos};

endmodule
