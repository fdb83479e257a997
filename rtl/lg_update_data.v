`include "lg_defines.vh"

// Data half of the update unit. It keeps what each of the eight update slots
// knows (table format, dimension, offsets, lr, eps, state, step factor), fills
// the gradient buffer from the gradient beats, has the step factor worked out
// once the gradient is in, runs the row chunks through the 16-lane arithmetic
// and streams the updated row out in the table format when it is told to.
module lg_update_data (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       jctx_valid,
    input  wire [      `LG_JOB_W-1:0] jctx_job,
    input  wire [       `LG_XU_W-1:0] jctx_info,
    input  wire [   `LG_NUM_JOBS-1:0] job_valid,
    // Slot start
    input  wire                       sd_start_valid,
    input  wire [    `LG_USLOT_W-1:0] sd_start_slot,
    input  wire [      `LG_JOB_W-1:0] sd_start_job,
    input  wire [                5:0] sd_start_grad_offset,
    input  wire [                5:0] sd_start_row_offset,
    // Gradient beats
    input  wire                       sd_grad_valid,
    input  wire [    `LG_USLOT_W-1:0] sd_grad_slot,
    input  wire [    `LG_BEATS_W-1:0] sd_grad_beat,
    input  wire [     `LG_DATA_W-1:0] sd_grad_data,
    input  wire                       sd_grad_done_valid,
    input  wire [    `LG_USLOT_W-1:0] sd_grad_done_slot,
    // State word
    input  wire                       sd_state_valid,
    input  wire [    `LG_USLOT_W-1:0] sd_state_slot,
    input  wire [               31:0] sd_state_value,
    // Step factor known
    output wire                       ds_step_valid,
    output wire [    `LG_USLOT_W-1:0] ds_step_slot,
    // Row from lg_convert
    input  wire                       cv_valid,
    input  wire                       cv_update,
    input  wire [    `LG_USLOT_W-1:0] cv_uslot,
    input  wire [    `LG_GROUP_W-1:0] cv_group,
    input  wire [      `LG_LANES-1:0] cv_mask,
    input  wire                       cv_first,
    input  wire                       cv_last,
    input  wire [`LG_LANE_DATA_W-1:0] cv_data,
    input  wire                       cv_end,
    output wire                       cv_ready_update,
    output wire [ `LG_NUM_USLOTS-1:0] row_ready,
    // Row computed
    output wire                       ds_done_valid,
    output wire [    `LG_USLOT_W-1:0] ds_done_slot,
    output wire [               31:0] ds_done_state,
    // Write-out
    input  wire                       sd_write_valid,
    output wire                       sd_write_ready,
    input  wire [    `LG_USLOT_W-1:0] sd_write_slot,
    output wire                       dw_valid,
    input  wire                       dw_ready,
    output wire [     `LG_DATA_W-1:0] dw_data,
    output wire [     `LG_STRB_W-1:0] dw_strb,
    output wire                       dw_last,
    // Cancel
    input  wire                       sd_cancel_valid,
    input  wire [    `LG_USLOT_W-1:0] sd_cancel_slot
);

    localparam SLOTS = `LG_NUM_USLOTS;

    integer s;

    // Job fields of the starting slot
    localparam FIELD_W = `LG_FMT_W + `LG_DIM_W + 1 + 32 + 32;

    wire [FIELD_W-1:0] start_fields;
    wire [`LG_FMT_W-1:0] start_format;
    wire [`LG_DIM_W-1:0] start_dim;
    wire start_opt;
    wire [31:0] start_lr;
    wire [31:0] start_eps;
    wire start_adagrad = start_opt == `LG_OPT_ADAGRAD;
    wire [FIELD_W-1:0] start_write = {
        jctx_info[`LG_XU_TBL_FMT+:`LG_FMT_W],
        jctx_info[`LG_XU_TBL_DIM+:`LG_DIM_W],
        jctx_info[`LG_XU_OPT],
        jctx_info[`LG_XU_LR+:32],
        jctx_info[`LG_XU_EPS+:32]
    };

    // The read is qualified with the reset because the state is random before
    // the first reset edge, and nothing read then is used
    lg_job_ctx #(
        .WIDTH(FIELD_W),
        .READS(1)
    ) u_job_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (start_write),
        .rd_valid (rst_n && sd_start_valid),
        .rd_job   (sd_start_job),
        .rd_data  (start_fields)
    );

    assign {start_format, start_dim, start_opt, start_lr, start_eps} = start_fields;

    // Slots that forget everything this cycle
    reg [SLOTS-1:0] kill_mask;

    always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            kill_mask[s] = (sd_start_valid && (sd_start_slot == s[`LG_USLOT_W-1:0])) ||
                (sd_cancel_valid && (sd_cancel_slot == s[`LG_USLOT_W-1:0]));
        end
    end

    // Per-slot state
    reg [SLOTS-1:0] live_reg;
    reg [SLOTS-1:0] adagrad_reg;
    reg [SLOTS-1:0] grad_done_reg;
    reg [SLOTS-1:0] state_known_reg;
    reg [SLOTS-1:0] scaled_known_reg;
    reg [SLOTS-1:0] step_known_reg;
    reg [SLOTS-1:0] step_sent_reg;
    reg [`LG_FMT_W-1:0] format_reg[0:SLOTS-1];
    reg [3:0] grad_shift_reg[0:SLOTS-1];
    reg [5:0] row_offset_reg[0:SLOTS-1];
    reg [SLOTS*`LG_DIM_W-1:0] dim_reg;
    reg [SLOTS*32-1:0] lr_reg;
    reg [SLOTS*32-1:0] eps_reg;
    reg [SLOTS*32-1:0] state_reg;
    reg [SLOTS*32-1:0] scaled_reg;
    reg [SLOTS*32-1:0] step_reg;
    reg [SLOTS*32-1:0] new_state_reg;

    reg grad_done_valid_reg;
    reg [`LG_USLOT_W-1:0] grad_done_slot_reg;

    wire sum_done_valid;
    wire [`LG_USLOT_W-1:0] sum_done_slot;
    wire [31:0] sum_done_scaled;
    wire step_done_valid;
    wire [`LG_USLOT_W-1:0] step_done_slot;
    wire [31:0] step_done_state;
    wire [31:0] step_done_factor;

    // Step factor known and every gradient beat in, lowest slot first
    wire [SLOTS-1:0] step_ready = live_reg & grad_done_reg & step_known_reg & ~step_sent_reg;
    reg [`LG_USLOT_W-1:0] step_pick;

    always @(*) begin
        step_pick = {`LG_USLOT_W{1'b0}};
        for (s = SLOTS - 1; s >= 0; s = s - 1) begin
            if (step_ready[s]) begin
                step_pick = s[`LG_USLOT_W-1:0];
            end
        end
    end

    reg                   step_valid_reg;
    reg [`LG_USLOT_W-1:0] step_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            live_reg            <= {SLOTS{1'b0}};
            grad_done_reg       <= {SLOTS{1'b0}};
            state_known_reg     <= {SLOTS{1'b0}};
            scaled_known_reg    <= {SLOTS{1'b0}};
            step_known_reg      <= {SLOTS{1'b0}};
            step_sent_reg       <= {SLOTS{1'b0}};
            grad_done_valid_reg <= 1'b0;
            step_valid_reg      <= 1'b0;
        end else begin
            grad_done_valid_reg <= sd_grad_done_valid;
            step_valid_reg      <= (step_ready != {SLOTS{1'b0}}) && !kill_mask[step_pick];
            if (step_ready != {SLOTS{1'b0}}) begin
                step_sent_reg[step_pick] <= 1'b1;
            end
            if (grad_done_valid_reg) begin
                grad_done_reg[grad_done_slot_reg] <= 1'b1;
                if (!adagrad_reg[grad_done_slot_reg]) begin
                    step_known_reg[grad_done_slot_reg] <= 1'b1;
                end
            end
            if (sd_state_valid) begin
                state_known_reg[sd_state_slot] <= 1'b1;
            end
            if (sum_done_valid) begin
                scaled_known_reg[sum_done_slot] <= 1'b1;
            end
            if (step_done_valid) begin
                step_known_reg[step_done_slot] <= 1'b1;
            end
            for (s = 0; s < SLOTS; s = s + 1) begin
                if (kill_mask[s]) begin
                    live_reg[s]         <= sd_start_valid && (sd_start_slot == s[`LG_USLOT_W-1:0]);
                    grad_done_reg[s]    <= 1'b0;
                    state_known_reg[s]  <= 1'b0;
                    scaled_known_reg[s] <= 1'b0;
                    step_known_reg[s]   <= 1'b0;
                    step_sent_reg[s]    <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        grad_done_slot_reg <= sd_grad_done_slot;
        step_slot_reg      <= step_pick;
        if (sd_start_valid) begin
            adagrad_reg[sd_start_slot]                  <= start_adagrad;
            format_reg[sd_start_slot]                   <= start_format;
            grad_shift_reg[sd_start_slot]               <= sd_start_grad_offset[5:2];
            row_offset_reg[sd_start_slot]               <= sd_start_row_offset;
            dim_reg[sd_start_slot*`LG_DIM_W+:`LG_DIM_W] <= start_dim;
            lr_reg[sd_start_slot*32+:32]                <= start_lr;
            eps_reg[sd_start_slot*32+:32]               <= start_eps;
            step_reg[sd_start_slot*32+:32]              <= start_lr;
        end
        if (sd_state_valid) begin
            state_reg[sd_state_slot*32+:32] <= sd_state_value;
        end
        if (sum_done_valid) begin
            scaled_reg[sum_done_slot*32+:32] <= sum_done_scaled;
        end
        if (step_done_valid) begin
            step_reg[step_done_slot*32+:32]      <= step_done_factor;
            new_state_reg[step_done_slot*32+:32] <= step_done_state;
        end
    end

    assign ds_step_valid = step_valid_reg;
    assign ds_step_slot  = step_slot_reg;

    // Step factor of row-wise Adagrad
    wire [SLOTS-1:0] sum_request = live_reg & adagrad_reg & grad_done_reg & ~scaled_known_reg;
    wire [SLOTS-1:0] factor_request = live_reg & adagrad_reg & scaled_known_reg & state_known_reg &
        ~step_known_reg;

    wire step_rd_valid;
    wire [1:0] step_rd_bank;
    wire [6:0] step_rd_addr;
    wire step_rd_grant;

    wire [4*`LG_DATA_W-1:0] rd_data;

    lg_update_sum u_sum (
        .clk            (clk),
        .rst_n          (rst_n),
        .sum_request    (sum_request),
        .slot_dim       (dim_reg),
        .kill_mask      (kill_mask),
        .rd_valid       (step_rd_valid),
        .rd_bank        (step_rd_bank),
        .rd_addr        (step_rd_addr),
        .rd_grant       (step_rd_grant),
        .rd_data        (rd_data),
        .sum_done_valid (sum_done_valid),
        .sum_done_slot  (sum_done_slot),
        .sum_done_scaled(sum_done_scaled)
    );

    lg_update_step u_step (
        .clk             (clk),
        .rst_n           (rst_n),
        .step_request    (factor_request),
        .slot_lr         (lr_reg),
        .slot_eps        (eps_reg),
        .slot_scaled     (scaled_reg),
        .slot_state      (state_reg),
        .kill_mask       (kill_mask),
        .step_done_valid (step_done_valid),
        .step_done_slot  (step_done_slot),
        .step_done_state (step_done_state),
        .step_done_factor(step_done_factor)
    );

    // Row chunks of a slot that has sent its step go to the arithmetic, and
    // the rest (row errors, cancelled slots, a chunk meeting its cancel) are
    // taken and dropped. An Adagrad row is looked up before its step is known,
    // so a chunk of a live slot without its step waits.
    wire alu_chunk = cv_valid && cv_update && !cv_end && live_reg[cv_uslot] &&
        step_sent_reg[cv_uslot] && !kill_mask[cv_uslot];
    wire step_wait = cv_valid && cv_update && !cv_end && live_reg[cv_uslot] &&
        !step_sent_reg[cv_uslot] && !kill_mask[cv_uslot];
    wire alu_ready;

    assign cv_ready_update = (!alu_chunk || alu_ready) && !step_wait;

    // Slots whose row chunks never meet step_wait. lg_assemble issues an
    // update row only while its bit is set, because a waiting chunk would
    // stall lg_convert for every lane. The bit only falls at a slot start,
    // and a slot starts again only after its last row has been taken.
    assign row_ready       = ~live_reg | step_sent_reg;

    wire                       alu_rd_valid;
    wire [                1:0] alu_rd_bank;
    wire [                6:0] alu_rd_addr;
    wire [                3:0] res_valid;
    wire [            4*7-1:0] res_addr;
    wire [4*`LG_UPD_LANES-1:0] res_mask;
    wire [   4*`LG_DATA_W-1:0] res_data;
    wire [                3:0] res_ready;
    wire                       row_done_valid;
    wire [    `LG_USLOT_W-1:0] row_done_slot;

    lg_update_alu u_alu (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (alu_chunk),
        .in_ready  (alu_ready),
        .in_slot   (cv_uslot),
        .in_group  (cv_group),
        .in_mask   (cv_mask),
        .in_last   (cv_last),
        .in_data   (cv_data),
        .slot_step (step_reg),
        .kill_mask (kill_mask),
        .rd_valid  (alu_rd_valid),
        .rd_bank   (alu_rd_bank),
        .rd_addr   (alu_rd_addr),
        .rd_data   (rd_data),
        .res_valid (res_valid),
        .res_addr  (res_addr),
        .res_mask  (res_mask),
        .res_data  (res_data),
        .res_ready (res_ready),
        .done_valid(row_done_valid),
        .done_slot (row_done_slot)
    );

    assign ds_done_valid = row_done_valid;
    assign ds_done_slot  = row_done_slot;
    assign ds_done_state = new_state_reg[row_done_slot*32+:32];

    // Write-out
    wire       pack_rd_valid;
    wire [1:0] pack_rd_bank;
    wire [6:0] pack_rd_addr;
    wire       pack_rd_grant;

    lg_update_pack u_pack (
        .clk         (clk),
        .rst_n       (rst_n),
        .start_valid (sd_write_valid),
        .start_ready (sd_write_ready),
        .start_slot  (sd_write_slot),
        .start_format(format_reg[sd_write_slot]),
        .start_offset(row_offset_reg[sd_write_slot]),
        .start_dim   (dim_reg[sd_write_slot*`LG_DIM_W+:`LG_DIM_W]),
        .rd_valid    (pack_rd_valid),
        .rd_bank     (pack_rd_bank),
        .rd_addr     (pack_rd_addr),
        .rd_grant    (pack_rd_grant),
        .rd_data     (rd_data),
        .dw_valid    (dw_valid),
        .dw_ready    (dw_ready),
        .dw_data     (dw_data),
        .dw_strb     (dw_strb),
        .dw_last     (dw_last)
    );

    // Gradient buffer
    lg_update_grad u_grad (
        .clk          (clk),
        .rst_n        (rst_n),
        .beat_valid   (sd_grad_valid),
        .beat_slot    (sd_grad_slot),
        .beat_index   (sd_grad_beat),
        .beat_shift   (grad_shift_reg[sd_grad_slot]),
        .beat_data    (sd_grad_data),
        .result_valid (res_valid),
        .result_addr  (res_addr),
        .result_mask  (res_mask),
        .result_data  (res_data),
        .result_ready (res_ready),
        .alu_rd_valid (alu_rd_valid),
        .alu_rd_bank  (alu_rd_bank),
        .alu_rd_addr  (alu_rd_addr),
        .pack_rd_valid(pack_rd_valid),
        .pack_rd_bank (pack_rd_bank),
        .pack_rd_addr (pack_rd_addr),
        .pack_rd_grant(pack_rd_grant),
        .step_rd_valid(step_rd_valid),
        .step_rd_bank (step_rd_bank),
        .step_rd_addr (step_rd_addr),
        .step_rd_grant(step_rd_grant),
        .rd_data      (rd_data)
    );

    // The front end reads the rest of the slice
    wire unused_fields = |{
        jctx_info[`LG_XU_LR-1:0],
        jctx_info[`LG_XU_TBL_DIM-1:`LG_XU_EPS+32],
        jctx_info[`LG_XU_OPT-1:`LG_XU_TBL_FMT+`LG_FMT_W]
    };

endmodule
