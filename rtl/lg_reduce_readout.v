`include "lg_defines.vh"

// Reads a finished lane out of the accumulator RAM one group at a time.
// MEAN groups are scaled by the lane's reciprocal in four passes of sixteen
// multipliers, and an empty bag reads as zeros without touching the RAM.
module lg_reduce_readout (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               req_valid,
    output wire                               req_ready,
    input  wire [             `LG_LANE_W-1:0] req_lane,
    input  wire                               req_discard,
    input  wire [          `LG_NUM_LANES-1:0] lane_empty,
    input  wire [          `LG_NUM_LANES-1:0] lane_mean,
    input  wire [       `LG_NUM_LANES*32-1:0] lane_recip,
    input  wire [`LG_NUM_LANES*`LG_DIM_W-1:0] lane_dim,
    output wire                               rd_want,
    input  wire                               rd_grant,
    output wire [             `LG_LANE_W-1:0] rd_lane,
    output wire [            `LG_GROUP_W-1:0] rd_group,
    input  wire [        `LG_LANE_DATA_W-1:0] rd_data,
    output wire                               free_valid,
    output wire [             `LG_LANE_W-1:0] free_lane,
    output wire                               ro_valid,
    input  wire                               ro_ready,
    output wire [             `LG_LANE_W-1:0] ro_lane,
    output wire [            `LG_GROUP_W-1:0] ro_group,
    output wire [        `LG_LANE_DATA_W-1:0] ro_data,
    output wire [              `LG_LANES-1:0] ro_mask,
    output wire                               ro_last
);

    localparam SCALE_LANES = 16;
    localparam PASSES = `LG_LANES / SCALE_LANES;
    localparam PASS_W = 2;
    localparam SLICE_W = SCALE_LANES * 32;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_READ = 3'd1;
    localparam [STATE_W-1:0] ST_DATA = 3'd2;
    localparam [STATE_W-1:0] ST_SCALE = 3'd3;
    localparam [STATE_W-1:0] ST_DRAIN = 3'd4;
    localparam [STATE_W-1:0] ST_OUT = 3'd5;

    reg  [        STATE_W-1:0] state_reg;
    reg  [     `LG_LANE_W-1:0] lane_reg;
    reg  [    `LG_GROUP_W-1:0] group_reg;
    reg  [      `LG_DIM_W-1:0] dim_reg;
    reg                        empty_reg;
    reg                        mean_reg;
    reg  [               31:0] recip_reg;
    reg  [         PASS_W-1:0] pass_reg;
    reg  [           PASS_W:0] results_reg;
    reg  [`LG_LANE_DATA_W-1:0] raw_reg;
    reg  [`LG_LANE_DATA_W-1:0] out_data_reg;
    reg  [      `LG_LANES-1:0] out_mask_reg;

    wire                       req_take = req_valid && (state_reg == ST_IDLE);
    wire                       out_take = (state_reg == ST_OUT) && ro_ready;
    wire [      `LG_DIM_W-1:0] next_start = {{1'b0, group_reg} + 5'd1, 6'd0};
    wire                       out_last = (next_start >= dim_reg);

    // Valid lanes of the current group
    reg  [      `LG_LANES-1:0] group_mask;

    always @(*) begin : p_group_mask
        integer i;

        for (i = 0; i < `LG_LANES; i = i + 1) begin
            group_mask[i] = ({1'b0, group_reg, i[5:0]} < dim_reg);
        end
    end

    // Scaling multipliers
    /* verilator lint_off UNUSEDSIGNAL */
    // The multipliers run in step, so the first valid stands for all
    wire [SCALE_LANES-1:0] scale_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [    SLICE_W-1:0] scale_result;
    wire [    SLICE_W-1:0] scale_operand = raw_reg[pass_reg*SLICE_W+:SLICE_W];

    genvar g;
    generate
        for (g = 0; g < SCALE_LANES; g = g + 1) begin : g_scale
            lg_fp_mul u_scale (
                .clk        (clk),
                .rst_n      (rst_n),
                .in_valid   (state_reg == ST_SCALE),
                .in_a       (scale_operand[g*32+:32]),
                .in_b       (recip_reg),
                .out_valid  (scale_valid[g]),
                .out_product(scale_result[g*32+:32])
            );
        end
    endgenerate

    // Masked-off lanes read as zero
    reg [`LG_LANE_DATA_W-1:0] data_mask;
    always @(*) begin : p_data_mask
        integer i;

        for (i = 0; i < `LG_LANES; i = i + 1) begin
            data_mask[i*32+:32] = {32{group_mask[i]}};
        end
    end

    wire [SLICE_W-1:0] result_mask = data_mask[results_reg[PASS_W-1:0]*SLICE_W+:SLICE_W];

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg   <= ST_IDLE;
            pass_reg    <= {PASS_W{1'b0}};
            results_reg <= {(PASS_W + 1) {1'b0}};
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (req_take && !req_discard) begin
                        state_reg <= ST_READ;
                    end
                end
                ST_READ: begin
                    if (empty_reg) begin
                        state_reg <= ST_OUT;
                    end else if (rd_grant) begin
                        state_reg <= ST_DATA;
                    end
                end
                ST_DATA: begin
                    state_reg   <= mean_reg ? ST_SCALE : ST_OUT;
                    pass_reg    <= {PASS_W{1'b0}};
                    results_reg <= {(PASS_W + 1) {1'b0}};
                end
                ST_SCALE: begin
                    pass_reg <= pass_reg + 1'b1;
                    if (pass_reg == PASSES[PASS_W-1:0] - 1'b1) begin
                        state_reg <= ST_DRAIN;
                    end
                end
                ST_DRAIN: begin
                    if (results_reg == PASSES[PASS_W:0]) begin
                        state_reg <= ST_OUT;
                    end
                end
                ST_OUT: begin
                    if (ro_ready) begin
                        state_reg <= out_last ? ST_IDLE : ST_READ;
                    end
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
            if (scale_valid[0]) begin
                results_reg <= results_reg + 1'b1;
            end
        end
    end

    // Lane and group
    always @(posedge clk) begin
        if (req_take) begin
            lane_reg  <= req_lane;
            group_reg <= {`LG_GROUP_W{1'b0}};
            dim_reg   <= lane_dim[req_lane*`LG_DIM_W+:`LG_DIM_W];
            empty_reg <= lane_empty[req_lane];
            mean_reg  <= lane_mean[req_lane];
            recip_reg <= lane_recip[req_lane*32+:32];
        end else if (out_take) begin
            group_reg <= group_reg + 1'b1;
        end
    end

    // Group data
    always @(posedge clk) begin
        if (state_reg == ST_READ && empty_reg) begin
            out_data_reg <= {`LG_LANE_DATA_W{1'b0}};
            out_mask_reg <= group_mask;
        end
        if (state_reg == ST_DATA) begin
            out_mask_reg <= group_mask;
            if (mean_reg) begin
                raw_reg <= rd_data;
            end else begin
                out_data_reg <= rd_data & data_mask;
            end
        end
        if (scale_valid[0]) begin
            out_data_reg[results_reg[PASS_W-1:0]*SLICE_W+:SLICE_W] <= scale_result & result_mask;
        end
    end

    assign req_ready  = (state_reg == ST_IDLE);
    assign rd_want    = (state_reg == ST_READ) && !empty_reg;
    assign rd_lane    = lane_reg;
    assign rd_group   = group_reg;
    assign free_valid = (req_take && req_discard) || (out_take && out_last);
    assign free_lane  = req_take ? req_lane : lane_reg;
    assign ro_valid   = (state_reg == ST_OUT);
    assign ro_lane    = lane_reg;
    assign ro_group   = group_reg;
    assign ro_data    = out_data_reg;
    assign ro_mask    = out_mask_reg;
    assign ro_last    = out_last;

endmodule
