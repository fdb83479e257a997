`include "lg_defines.vh"

/* verilator lint_off UNUSEDSIGNAL */
// Inputs are unused until the unit is built

module lg_update (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                abort_valid,
    input  wire [             `LG_QUEUE_W-1:0] abort_queue,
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
    output wire [               `LG_ROW_W-1:0] uinv_row
);

    // The update unit is not built yet. It reports itself absent, so UPDATE
    // jobs are rejected at admission, and it drives no request.
    assign upd_present       = 1'b0;
    assign update_q_busy     = {`LG_NUM_QUEUES{1'b0}};
    assign haz_release_valid = 1'b0;
    assign haz_release_slot  = {`LG_USLOT_W{1'b0}};
    assign ujob_ready        = 1'b0;
    assign ujob_done_valid   = 1'b0;
    assign ujob_done_job     = {`LG_JOB_W{1'b0}};
    assign ujob_done_status  = 8'd0;
    assign su_req_valid      = 1'b0;
    assign su_req_addr       = {`LG_ADDR_W{1'b0}};
    assign su_req_beats      = {`LG_BEATS_W{1'b0}};
    assign su_req_tag        = {`LG_SR_TAG_W{1'b0}};
    assign su_req_queue      = {`LG_QUEUE_W{1'b0}};
    assign ul_valid          = 1'b0;
    assign ul_slot           = {`LG_USLOT_W{1'b0}};
    assign ul_job            = {`LG_JOB_W{1'b0}};
    assign ul_table          = {`LG_TABLE_W{1'b0}};
    assign ul_gen_slot       = 1'b0;
    assign ul_row            = {`LG_ROW_W{1'b0}};
    assign ul_beats          = {`LG_BEATS_W{1'b0}};
    assign cv_ready_update   = 1'b1;
    assign uw_valid          = 1'b0;
    assign uw_addr           = {`LG_ADDR_W{1'b0}};
    assign uw_beats          = {`LG_BEATS_W{1'b0}};
    assign uw_data           = {`LG_DATA_W{1'b0}};
    assign uw_strb           = {`LG_STRB_W{1'b0}};
    assign uw_last           = 1'b0;
    assign uinv_valid        = 1'b0;
    assign uinv_table        = {`LG_TABLE_W{1'b0}};
    assign uinv_slot         = 1'b0;
    assign uinv_row          = {`LG_ROW_W{1'b0}};

endmodule
/* verilator lint_on UNUSEDSIGNAL */
