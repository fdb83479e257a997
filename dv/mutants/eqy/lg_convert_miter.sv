`include "lg_defines.vh"

// Gold and gate lg_convert side by side on the same inputs
module lg_convert_miter (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        dl_valid,
    input wire [      `LG_LANE_W-1:0] dl_lane,
    input wire [       `LG_JOB_W-1:0] dl_job,
    input wire                        dl_update,
    input wire [     `LG_USLOT_W-1:0] dl_uslot,
    input wire [     `LG_GROUP_W-1:0] dl_group,
    input wire                        dl_half,
    input wire [       `LG_LANES-1:0] dl_mask,
    input wire                        dl_first,
    input wire                        dl_last,
    input wire [       `LG_FMT_W-1:0] dl_fmt,
    input wire [`LG_CHUNK_DATA_W-1:0] dl_data,
    input wire [                31:0] dl_weight,
    input wire [                31:0] dl_scale,
    input wire [                31:0] dl_bias,
    input wire                        dl_end,
    input wire [    `LG_BAGLEN_W-1:0] dl_count,
    input wire [        `LG_EC_W-1:0] dl_cause,
    input wire [                 1:0] dl_resp,
    input wire [       `LG_POS_W-1:0] dl_pos,
    input wire                        cv_ready
);

    localparam LANES = `LG_LANES;
    localparam STAGES = 8;
    localparam SIDE_W = `LG_LANE_W + `LG_JOB_W + 1 + `LG_USLOT_W + `LG_GROUP_W + `LG_LANES + 2 + 32 +
                        1 + `LG_BAGLEN_W + `LG_EC_W + 2 + `LG_POS_W;

    wire                       gold_dl_ready;
    wire                       gold_cv_valid;
    wire [     `LG_LANE_W-1:0] gold_cv_lane;
    wire [      `LG_JOB_W-1:0] gold_cv_job;
    wire                       gold_cv_update;
    wire [    `LG_USLOT_W-1:0] gold_cv_uslot;
    wire [    `LG_GROUP_W-1:0] gold_cv_group;
    wire [      `LG_LANES-1:0] gold_cv_mask;
    wire                       gold_cv_first;
    wire                       gold_cv_last;
    wire [`LG_LANE_DATA_W-1:0] gold_cv_data;
    wire [               31:0] gold_cv_weight;
    wire                       gold_cv_end;
    wire [   `LG_BAGLEN_W-1:0] gold_cv_count;
    wire [       `LG_EC_W-1:0] gold_cv_cause;
    wire [                1:0] gold_cv_resp;
    wire [      `LG_POS_W-1:0] gold_cv_pos;
    wire [  `LG_NUM_LANES-1:0] gold_lane_busy;

    wire                       gate_dl_ready;
    wire                       gate_cv_valid;
    wire [     `LG_LANE_W-1:0] gate_cv_lane;
    wire [      `LG_JOB_W-1:0] gate_cv_job;
    wire                       gate_cv_update;
    wire [    `LG_USLOT_W-1:0] gate_cv_uslot;
    wire [    `LG_GROUP_W-1:0] gate_cv_group;
    wire [      `LG_LANES-1:0] gate_cv_mask;
    wire                       gate_cv_first;
    wire                       gate_cv_last;
    wire [`LG_LANE_DATA_W-1:0] gate_cv_data;
    wire [               31:0] gate_cv_weight;
    wire                       gate_cv_end;
    wire [   `LG_BAGLEN_W-1:0] gate_cv_count;
    wire [       `LG_EC_W-1:0] gate_cv_cause;
    wire [                1:0] gate_cv_resp;
    wire [      `LG_POS_W-1:0] gate_cv_pos;
    wire [  `LG_NUM_LANES-1:0] gate_lane_busy;

    lg_convert gold (
        .clk      (clk),
        .rst_n    (rst_n),
        .dl_valid (dl_valid),
        .dl_ready (gold_dl_ready),
        .dl_lane  (dl_lane),
        .dl_job   (dl_job),
        .dl_update(dl_update),
        .dl_uslot (dl_uslot),
        .dl_group (dl_group),
        .dl_half  (dl_half),
        .dl_mask  (dl_mask),
        .dl_first (dl_first),
        .dl_last  (dl_last),
        .dl_fmt   (dl_fmt),
        .dl_data  (dl_data),
        .dl_weight(dl_weight),
        .dl_scale (dl_scale),
        .dl_bias  (dl_bias),
        .dl_end   (dl_end),
        .dl_count (dl_count),
        .dl_cause (dl_cause),
        .dl_resp  (dl_resp),
        .dl_pos   (dl_pos),
        .cv_valid (gold_cv_valid),
        .cv_lane  (gold_cv_lane),
        .cv_job   (gold_cv_job),
        .cv_update(gold_cv_update),
        .cv_uslot (gold_cv_uslot),
        .cv_group (gold_cv_group),
        .cv_mask  (gold_cv_mask),
        .cv_first (gold_cv_first),
        .cv_last  (gold_cv_last),
        .cv_data  (gold_cv_data),
        .cv_weight(gold_cv_weight),
        .cv_end   (gold_cv_end),
        .cv_count (gold_cv_count),
        .cv_cause (gold_cv_cause),
        .cv_resp  (gold_cv_resp),
        .cv_pos   (gold_cv_pos),
        .cv_ready (cv_ready),
        .lane_busy(gold_lane_busy)
    );

    lg_convert_gate gate (
        .clk      (clk),
        .rst_n    (rst_n),
        .dl_valid (dl_valid),
        .dl_ready (gate_dl_ready),
        .dl_lane  (dl_lane),
        .dl_job   (dl_job),
        .dl_update(dl_update),
        .dl_uslot (dl_uslot),
        .dl_group (dl_group),
        .dl_half  (dl_half),
        .dl_mask  (dl_mask),
        .dl_first (dl_first),
        .dl_last  (dl_last),
        .dl_fmt   (dl_fmt),
        .dl_data  (dl_data),
        .dl_weight(dl_weight),
        .dl_scale (dl_scale),
        .dl_bias  (dl_bias),
        .dl_end   (dl_end),
        .dl_count (dl_count),
        .dl_cause (dl_cause),
        .dl_resp  (dl_resp),
        .dl_pos   (dl_pos),
        .cv_valid (gate_cv_valid),
        .cv_lane  (gate_cv_lane),
        .cv_job   (gate_cv_job),
        .cv_update(gate_cv_update),
        .cv_uslot (gate_cv_uslot),
        .cv_group (gate_cv_group),
        .cv_mask  (gate_cv_mask),
        .cv_first (gate_cv_first),
        .cv_last  (gate_cv_last),
        .cv_data  (gate_cv_data),
        .cv_weight(gate_cv_weight),
        .cv_end   (gate_cv_end),
        .cv_count (gate_cv_count),
        .cv_cause (gate_cv_cause),
        .cv_resp  (gate_cv_resp),
        .cv_pos   (gate_cv_pos),
        .cv_ready (cv_ready),
        .lane_busy(gate_lane_busy)
    );

    // Outputs
    wire outputs_same = (gold_dl_ready == gate_dl_ready) &&
                        ({gold_cv_valid, gold_cv_lane, gold_cv_job, gold_cv_update, gold_cv_uslot,
                          gold_cv_group, gold_cv_mask, gold_cv_first, gold_cv_last, gold_cv_data,
                          gold_cv_weight, gold_cv_end, gold_cv_count, gold_cv_cause, gold_cv_resp,
                          gold_cv_pos, gold_lane_busy} ==
                         {gate_cv_valid, gate_cv_lane, gate_cv_job, gate_cv_update, gate_cv_uslot,
                          gate_cv_group, gate_cv_mask, gate_cv_first, gate_cv_last, gate_cv_data,
                          gate_cv_weight, gate_cv_end, gate_cv_count, gate_cv_cause, gate_cv_resp,
                          gate_cv_pos, gate_lane_busy});

`define LG_SAME(path) (gold.path == gate.path)

    // Stage 0 registers may differ while valid_pipe_reg[0] is clear
    wire stage0_same = `LG_SAME(value_reg) && `LG_SAME(code_reg) && `LG_SAME(bias_pipe_reg[31:0]) &&
                       `LG_SAME(side_pipe_reg[SIDE_W-1:0]);

    // Control, later stages and the skid buffer
    wire control_same = `LG_SAME(running_reg) && `LG_SAME(valid_pipe_reg) &&
                        `LG_SAME(side_pipe_reg[STAGES*SIDE_W-1:SIDE_W]) &&
                        `LG_SAME(bias_pipe_reg[127:32]) &&
                        `LG_SAME(u_out_skid.main_valid_reg) && `LG_SAME(u_out_skid.main_data_reg) &&
                        `LG_SAME(u_out_skid.skid_valid_reg) && `LG_SAME(u_out_skid.skid_data_reg);

    // Multiplier and adder of each lane
    wire [LANES-1:0] lanes_same;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire mul_same = `LG_SAME(g_lane[lane].u_mul.s1_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_part_low_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_part_high_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_exp_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_nan_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_inf_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s1_zero_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_product_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_left_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_right_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_right_en_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_exp_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_nan_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_inf_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s2_zero_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s3_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_mul.s3_product_reg);

            wire add_same = `LG_SAME(g_lane[lane].u_add.s1_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_big_mant_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_small_mant_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_exp_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_diff_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_sub_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_zero_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_nan_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_inf_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s1_inf_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_big_mant_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_small_ext_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_exp_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_sub_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_zero_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_nan_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_inf_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s2_inf_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_sum_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_shift_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_exp_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_zero_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_nan_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_inf_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s3_inf_sign_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s4_valid_reg) &&
                            `LG_SAME(g_lane[lane].u_add.s4_sum_reg);

            assign lanes_same[lane] = mul_same && add_same;
        end
    endgenerate

    // Items held per bag lane
    wire [`LG_NUM_LANES-1:0] held_same;

    generate
        for (lane = 0; lane < `LG_NUM_LANES; lane = lane + 1) begin : g_held
            assign held_same[lane] = `LG_SAME(g_held[lane].held_reg);
        end
    endgenerate

`undef LG_SAME

    // Both copies start from the same register contents. The reset is a free
    // input, so the proof covers every reset sequence.
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (stage0_same && control_same && &lanes_same && &held_same);
        end
    end

    // Equal outputs, and the invariant that makes them 1-inductive
    always @(*) begin
        assert (outputs_same);
        assert (control_same);
        assert (&lanes_same);
        assert (&held_same);
        assert (!gold.valid_pipe_reg[0] || stage0_same);
    end

endmodule
