`include "lg_defines.vh"

// Row chunk conversion to 64 FP32 lanes. Every chunk takes the same path so
// order is kept: a register stage, a multiplier and an adder. INT8 and INT4
// lanes compute scale x q + bias. Float lanes are widened to FP32 first and
// computed as x * 1 + (-0), which returns the value exactly and turns every
// NaN into 0x7FC00000. The whole pipeline holds while the output skid buffer
// is full.
module lg_convert (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dl_valid,
    output wire                        dl_ready,
    input  wire [      `LG_LANE_W-1:0] dl_lane,
    input  wire [       `LG_JOB_W-1:0] dl_job,
    input  wire                        dl_update,
    input  wire [     `LG_USLOT_W-1:0] dl_uslot,
    input  wire [     `LG_GROUP_W-1:0] dl_group,
    /* verilator lint_off UNUSEDSIGNAL */
    // FP32 lanes 32 to 63 read the same element bytes as lanes 0 to 31 and
    // the lane mask picks the half, so the flag itself is not needed
    input  wire                        dl_half,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `LG_LANES-1:0] dl_mask,
    input  wire                        dl_first,
    input  wire                        dl_last,
    input  wire [       `LG_FMT_W-1:0] dl_fmt,
    input  wire [`LG_CHUNK_DATA_W-1:0] dl_data,
    input  wire [                31:0] dl_weight,
    input  wire [                31:0] dl_scale,
    input  wire [                31:0] dl_bias,
    input  wire                        dl_end,
    input  wire [    `LG_BAGLEN_W-1:0] dl_count,
    input  wire [        `LG_EC_W-1:0] dl_cause,
    input  wire [                 1:0] dl_resp,
    input  wire [       `LG_POS_W-1:0] dl_pos,
    output wire                        cv_valid,
    output wire [      `LG_LANE_W-1:0] cv_lane,
    output wire [       `LG_JOB_W-1:0] cv_job,
    output wire                        cv_update,
    output wire [     `LG_USLOT_W-1:0] cv_uslot,
    output wire [     `LG_GROUP_W-1:0] cv_group,
    output wire [       `LG_LANES-1:0] cv_mask,
    output wire                        cv_first,
    output wire                        cv_last,
    output wire [ `LG_LANE_DATA_W-1:0] cv_data,
    output wire [                31:0] cv_weight,
    output wire                        cv_end,
    output wire [    `LG_BAGLEN_W-1:0] cv_count,
    output wire [        `LG_EC_W-1:0] cv_cause,
    output wire [                 1:0] cv_resp,
    output wire [       `LG_POS_W-1:0] cv_pos,
    input  wire                        cv_ready,
    output wire [   `LG_NUM_LANES-1:0] lane_busy
);

    localparam LANES = `LG_LANES;
    localparam FP32_PER_CHUNK = `LG_CHUNK_DATA_W / 32;
    localparam SIDE_W = `LG_LANE_W + `LG_JOB_W + 1 + `LG_USLOT_W + `LG_GROUP_W + `LG_LANES + 2 + 32 +
                        1 + `LG_BAGLEN_W + `LG_EC_W + 2 + `LG_POS_W;
    localparam OUT_W = SIDE_W + `LG_LANE_DATA_W;

    // Stage 0 converts, stages 1 to 3 multiply and stages 4 to 7 add
    localparam STAGES = 8;
    localparam MUL_LAST = 3;
    localparam [7:0] INT_ONE = 8'd1;
    localparam [31:0] FP32_NEG_ZERO = 32'h80000000;

    wire advance;
    wire out_ready;
    reg  running_reg;

    // No chunk is taken in reset or in the cycle after it
    always @(posedge clk) begin
        if (!rst_n) begin
            running_reg <= 1'b0;
        end else begin
            running_reg <= 1'b1;
        end
    end

    assign advance  = out_ready;
    assign dl_ready = out_ready && running_reg;

    wire                       dl_take = dl_valid && dl_ready;
    wire                       is_int = (dl_fmt == `LG_FMT_INT8) || (dl_fmt == `LG_FMT_INT4);

    // Widen float elements, integer lanes take the scale
    wire [`LG_LANE_DATA_W-1:0] widened;
    wire [        LANES*8-1:0] int_code;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_widen
            wire [31:0] fp32_value = dl_data[(lane%FP32_PER_CHUNK)*32+:32];
            wire [15:0] half_code = dl_data[lane*16+:16];
            wire [ 7:0] byte_code = dl_data[lane*8+:8];
            wire [ 3:0] nibble_code = dl_data[lane*4+:4];
            wire [31:0] bf16_value;
            wire [31:0] fp16_value;
            wire [31:0] e4m3_value;
            reg  [31:0] lane_value;
            reg  [ 7:0] lane_code;

            lg_fp_bf16_to_fp32 u_bf16 (
                .in_value (half_code),
                .out_value(bf16_value)
            );

            lg_fp_fp16_to_fp32 u_fp16 (
                .in_value (half_code),
                .out_value(fp16_value)
            );

            lg_fp_e4m3_to_fp32 u_e4m3 (
                .in_value (byte_code),
                .out_value(e4m3_value)
            );

            always @(*) begin
                lane_code = INT_ONE;
                case (dl_fmt)
                    `LG_FMT_BF16: lane_value = bf16_value;
                    `LG_FMT_FP16: lane_value = fp16_value;
                    `LG_FMT_FP8:  lane_value = e4m3_value;
                    `LG_FMT_INT8: begin
                        lane_value = dl_scale;
                        lane_code  = byte_code;
                    end
                    `LG_FMT_INT4: begin
                        lane_value = dl_scale;
                        lane_code  = {4'd0, nibble_code};
                    end
                    default:      lane_value = fp32_value;
                endcase
            end

            assign widened[lane*32+:32] = lane_value;
            assign int_code[lane*8+:8]  = lane_code;
        end
    endgenerate

    // Stage 0 registers
    reg [STAGES-1:0] valid_pipe_reg;
    reg [STAGES*SIDE_W-1:0] side_pipe_reg;
    reg [`LG_LANE_DATA_W-1:0] value_reg;
    reg [LANES*8-1:0] code_reg;
    reg [(MUL_LAST+1)*32-1:0] bias_pipe_reg;

    wire [SIDE_W-1:0] side_in = {
        dl_lane,
        dl_job,
        dl_update,
        dl_uslot,
        dl_group,
        dl_mask,
        dl_first,
        dl_last,
        dl_weight,
        dl_end,
        dl_count,
        dl_cause,
        dl_resp,
        dl_pos
    };

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_pipe_reg <= {STAGES{1'b0}};
        end else if (advance) begin
            valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], dl_take};
        end
    end

    always @(posedge clk) begin
        if (advance && dl_take) begin
            value_reg                 <= widened;
            code_reg                  <= int_code;
            bias_pipe_reg[31:0]       <= is_int ? dl_bias : FP32_NEG_ZERO;
            side_pipe_reg[SIDE_W-1:0] <= side_in;
        end
    end

    // Chunk fields and bias follow the lanes
    integer stage;

    always @(posedge clk) begin
        for (stage = 1; stage < STAGES; stage = stage + 1) begin
            if (advance && valid_pipe_reg[stage-1]) begin
                side_pipe_reg[stage*SIDE_W+:SIDE_W] <= side_pipe_reg[(stage-1)*SIDE_W+:SIDE_W];
            end
        end
        for (stage = 1; stage <= MUL_LAST; stage = stage + 1) begin
            if (advance && valid_pipe_reg[stage-1]) begin
                bias_pipe_reg[stage*32+:32] <= bias_pipe_reg[(stage-1)*32+:32];
            end
        end
    end

    // Multiply then add, per lane. The second multiplier operand is an 8-bit
    // integer, so synthesis trims the partial products to 24 x 8.
    wire [`LG_LANE_DATA_W-1:0] product;
    wire [`LG_LANE_DATA_W-1:0] result;
    /* verilator lint_off UNUSEDSIGNAL */
    // Every lane moves in step with valid_pipe_reg, so lane valids are unused
    wire [          LANES-1:0] product_valid;
    wire [          LANES-1:0] result_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [31:0] code_value;

            lg_fp_uint8_to_fp32 u_code (
                .in_value (code_reg[lane*8+:8]),
                .out_value(code_value)
            );

            lg_fp_mul_pipe u_mul (
                .clk        (clk),
                .rst_n      (rst_n),
                .enable     (advance),
                .in_valid   (valid_pipe_reg[0]),
                .in_a       (value_reg[lane*32+:32]),
                .in_b       (code_value),
                .out_valid  (product_valid[lane]),
                .out_product(product[lane*32+:32])
            );

            lg_fp_add_pipe u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .enable   (advance),
                .in_valid (valid_pipe_reg[MUL_LAST]),
                .in_a     (product[lane*32+:32]),
                .in_b     (bias_pipe_reg[MUL_LAST*32+:32]),
                .out_valid(result_valid[lane]),
                .out_sum  (result[lane*32+:32])
            );
        end
    endgenerate

    // Output skid buffer
    wire [OUT_W-1:0] out_data;

    lg_skid #(
        .WIDTH(OUT_W)
    ) u_out_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(valid_pipe_reg[STAGES-1]),
        .s_ready(out_ready),
        .s_data ({side_pipe_reg[(STAGES-1)*SIDE_W+:SIDE_W], result}),
        .m_valid(cv_valid),
        .m_ready(cv_ready),
        .m_data (out_data)
    );

    // Items held per lane
    //
    // lg_index frames a lane again only while its count is zero. lg_reduce
    // matches items to bags by lane alone, so a late item of an aborted bag
    // would otherwise count for the next bag on the lane. Ten items at most
    // fit in the stages and the skid buffer.
    localparam HELD_W = 4;

    wire cv_take = cv_valid && cv_ready;

    generate
        for (lane = 0; lane < `LG_NUM_LANES; lane = lane + 1) begin : g_held
            wire              held_in = dl_take && !dl_update && (dl_lane == lane);
            wire              held_out = cv_take && !cv_update && (cv_lane == lane);
            reg  [HELD_W-1:0] held_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    held_reg <= {HELD_W{1'b0}};
                end else begin
                    held_reg <= held_reg + {{(HELD_W - 1) {1'b0}}, held_in} -
                                {{(HELD_W - 1) {1'b0}}, held_out};
                end
            end

            assign lane_busy[lane] = (held_reg != {HELD_W{1'b0}});
        end
    endgenerate

    assign {
        cv_lane,
        cv_job,
        cv_update,
        cv_uslot,
        cv_group,
        cv_mask,
        cv_first,
        cv_last,
        cv_weight,
        cv_end,
        cv_count,
        cv_cause,
        cv_resp,
        cv_pos,
        cv_data
    } = out_data;

endmodule
