`include "lg_defines.vh"

/* verilator lint_off UNUSEDSIGNAL */
// Inputs are unused until the data path is built

// Data half of the update unit: gradient buffer, step factor, row arithmetic
// and write-out formatting. This first version takes every chunk, reports a
// slot's step once its gradient is in and its row done after the last chunk,
// and streams nothing.
module lg_update_data (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    input  wire                             sd_start_valid,
    input  wire [          `LG_USLOT_W-1:0] sd_start_slot,
    input  wire [            `LG_JOB_W-1:0] sd_start_job,
    input  wire [                      5:0] sd_start_grad_offset,
    input  wire [                      5:0] sd_start_row_offset,
    input  wire                             sd_grad_valid,
    input  wire [          `LG_USLOT_W-1:0] sd_grad_slot,
    input  wire [          `LG_BEATS_W-1:0] sd_grad_beat,
    input  wire [           `LG_DATA_W-1:0] sd_grad_data,
    input  wire                             sd_grad_done_valid,
    input  wire [          `LG_USLOT_W-1:0] sd_grad_done_slot,
    input  wire                             sd_state_valid,
    input  wire [          `LG_USLOT_W-1:0] sd_state_slot,
    input  wire [                     31:0] sd_state_value,
    output wire                             ds_step_valid,
    output wire [          `LG_USLOT_W-1:0] ds_step_slot,
    input  wire                             cv_valid,
    input  wire                             cv_update,
    input  wire [          `LG_USLOT_W-1:0] cv_uslot,
    input  wire [          `LG_GROUP_W-1:0] cv_group,
    input  wire [            `LG_LANES-1:0] cv_mask,
    input  wire                             cv_first,
    input  wire                             cv_last,
    input  wire [      `LG_LANE_DATA_W-1:0] cv_data,
    input  wire                             cv_end,
    output wire                             cv_ready_update,
    output wire                             ds_done_valid,
    output wire [          `LG_USLOT_W-1:0] ds_done_slot,
    output wire [                     31:0] ds_done_state,
    input  wire                             sd_write_valid,
    output wire                             sd_write_ready,
    input  wire [          `LG_USLOT_W-1:0] sd_write_slot,
    output wire                             dw_valid,
    input  wire                             dw_ready,
    output wire [           `LG_DATA_W-1:0] dw_data,
    output wire [           `LG_STRB_W-1:0] dw_strb,
    output wire                             dw_last,
    input  wire                             sd_cancel_valid,
    input  wire [          `LG_USLOT_W-1:0] sd_cancel_slot
);

    reg                   step_valid_reg;
    reg [`LG_USLOT_W-1:0] step_slot_reg;
    reg                   done_valid_reg;
    reg [`LG_USLOT_W-1:0] done_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            step_valid_reg <= 1'b0;
            step_slot_reg  <= {`LG_USLOT_W{1'b0}};
            done_valid_reg <= 1'b0;
            done_slot_reg  <= {`LG_USLOT_W{1'b0}};
        end else begin
            step_valid_reg <= sd_grad_done_valid;
            step_slot_reg  <= sd_grad_done_slot;
            done_valid_reg <= cv_valid && cv_update && !cv_end && cv_last;
            done_slot_reg  <= cv_uslot;
        end
    end

    assign ds_step_valid   = step_valid_reg;
    assign ds_step_slot    = step_slot_reg;
    assign cv_ready_update = 1'b1;
    assign ds_done_valid   = done_valid_reg;
    assign ds_done_slot    = done_slot_reg;
    assign ds_done_state   = 32'd0;
    assign sd_write_ready  = 1'b0;
    assign dw_valid        = 1'b0;
    assign dw_data         = {`LG_DATA_W{1'b0}};
    assign dw_strb         = {`LG_STRB_W{1'b0}};
    assign dw_last         = 1'b0;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
