`include "lg_defines.vh"

// Fold, lane tree and scale of the Adagrad sum of squares, one slot at a time,
// on an adder bank of its own so that it runs while lg_update_sum takes the
// next slot's words. The four partial sums of every lane are folded as
// (q0 + q1) + (q2 + q3), the 16 lane sums are added in the balanced tree by
// feeding the adder's output back to its input, and the sum is multiplied by
// RNE(1/dim). The reciprocal is kept for the next slot of the same dimension.
module lg_update_fold (
    input  wire                      clk,
    input  wire                      rst_n,
    // Partial sums of one slot
    input  wire                      take_valid,
    input  wire [   `LG_USLOT_W-1:0] take_slot,
    input  wire [     `LG_DIM_W-1:0] take_dim,
    input  wire                      take_killed,
    output wire                      hold_release,
    input  wire [    `LG_DATA_W-1:0] hold_0,
    input  wire [    `LG_DATA_W-1:0] hold_1,
    input  wire [    `LG_DATA_W-1:0] hold_2,
    input  wire [    `LG_DATA_W-1:0] hold_3,
    input  wire [`LG_NUM_USLOTS-1:0] kill_mask,
    // Slot leaves, with or without a result
    output wire                      free_valid,
    output wire [   `LG_USLOT_W-1:0] free_slot,
    output wire                      sum_done_valid,
    output wire [   `LG_USLOT_W-1:0] sum_done_slot,
    output wire [              31:0] sum_done_scaled
);

    localparam LANE_W = 32;
    localparam TREE_LEVELS = 3'd4;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_SECOND = 3'd1;
    localparam [STATE_W-1:0] ST_PAIRS = 3'd2;
    localparam [STATE_W-1:0] ST_TREE = 3'd3;
    localparam [STATE_W-1:0] ST_SCALE = 3'd4;
    localparam [STATE_W-1:0] ST_SCALE_WAIT = 3'd5;
    localparam [STATE_W-1:0] ST_DONE = 3'd6;

    genvar l;

    reg [STATE_W-1:0] state_reg;
    reg [`LG_USLOT_W-1:0] slot_reg;
    reg killed_reg;
    reg pair_seen_reg;
    reg [2:0] level_reg;
    reg [`LG_DATA_W-1:0] pair_reg;
    reg [31:0] total_reg;
    reg [31:0] value_reg;
    reg [`LG_DIM_W-1:0] recip_dim_reg;
    reg recip_known_reg;
    reg [31:0] recip_reg;

    wire take = (state_reg == ST_IDLE) && take_valid;

    wire [`LG_DATA_W-1:0] sum;
    wire [`LG_UPD_LANES-1:0] sum_valid;
    wire sum_out = sum_valid[0];

    // Adder issues
    wire pair_issue = (state_reg == ST_PAIRS) && sum_out && pair_seen_reg;
    wire tree_issue = (state_reg == ST_TREE) && sum_out && (level_reg != TREE_LEVELS);
    wire add_valid = take || (state_reg == ST_SECOND) || pair_issue || tree_issue;

    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_lane
            reg [31:0] add_a;
            reg [31:0] add_b;

            always @(*) begin
                case (state_reg)
                    ST_IDLE: begin
                        add_a = hold_0[l*LANE_W+:LANE_W];
                        add_b = hold_1[l*LANE_W+:LANE_W];
                    end
                    ST_SECOND: begin
                        add_a = hold_2[l*LANE_W+:LANE_W];
                        add_b = hold_3[l*LANE_W+:LANE_W];
                    end
                    ST_PAIRS: begin
                        add_a = pair_reg[l*LANE_W+:LANE_W];
                        add_b = sum[l*LANE_W+:LANE_W];
                    end
                    default: begin
                        add_a = sum[((2*l)%`LG_UPD_LANES)*LANE_W+:LANE_W];
                        add_b = sum[((2*l+1)%`LG_UPD_LANES)*LANE_W+:LANE_W];
                    end
                endcase
            end

            lg_fp_add_pipe u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .enable   (1'b1),
                .in_valid (add_valid),
                .in_a     (add_a),
                .in_b     (add_b),
                .out_valid(sum_valid[l]),
                .out_sum  (sum[l*LANE_W+:LANE_W])
            );
        end
    endgenerate

    // Reciprocal of the dimension
    wire        recip_hit = recip_known_reg && (recip_dim_reg == take_dim);
    wire        recip_busy;
    wire        recip_done;
    wire [31:0] recip_value;

    lg_fp_recip u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (take && !recip_hit),
        .in_count ({{(17 - `LG_DIM_W) {1'b0}}, take_dim}),
        .busy     (recip_busy),
        .done     (recip_done),
        .out_recip(recip_value)
    );

    // Scale
    wire        scale_issue = (state_reg == ST_SCALE) && recip_known_reg;
    wire        product_valid;
    wire [31:0] product;

    lg_fp_mul_pipe u_scale (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (1'b1),
        .in_valid   (scale_issue),
        .in_a       (total_reg),
        .in_b       (recip_reg),
        .out_valid  (product_valid),
        .out_product(product)
    );

    // Sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= ST_IDLE;
            slot_reg        <= {`LG_USLOT_W{1'b0}};
            killed_reg      <= 1'b0;
            pair_seen_reg   <= 1'b0;
            level_reg       <= 3'd0;
            recip_known_reg <= 1'b0;
        end else begin
            if (kill_mask[slot_reg] && (state_reg != ST_IDLE)) begin
                killed_reg <= 1'b1;
            end
            if (take && !recip_hit) begin
                recip_known_reg <= 1'b0;
            end else if (recip_done) begin
                recip_known_reg <= 1'b1;
            end

            case (state_reg)
                ST_IDLE: begin
                    if (take) begin
                        slot_reg      <= take_slot;
                        killed_reg    <= take_killed || kill_mask[take_slot];
                        pair_seen_reg <= 1'b0;
                        level_reg     <= 3'd0;
                        state_reg     <= ST_SECOND;
                    end
                end
                ST_SECOND: begin
                    state_reg <= ST_PAIRS;
                end
                ST_PAIRS: begin
                    if (sum_out) begin
                        pair_seen_reg <= 1'b1;
                        if (pair_seen_reg) begin
                            state_reg <= ST_TREE;
                        end
                    end
                end
                ST_TREE: begin
                    if (sum_out) begin
                        level_reg <= level_reg + 1'b1;
                        if (level_reg == TREE_LEVELS) begin
                            state_reg <= ST_SCALE;
                        end
                    end
                end
                ST_SCALE: begin
                    if (recip_known_reg) begin
                        state_reg <= ST_SCALE_WAIT;
                    end
                end
                ST_SCALE_WAIT: begin
                    if (product_valid) begin
                        state_reg <= ST_DONE;
                    end
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Data registers
    always @(posedge clk) begin
        if (take && !recip_hit) begin
            recip_dim_reg <= take_dim;
        end
        if (recip_done) begin
            recip_reg <= recip_value;
        end
        if ((state_reg == ST_PAIRS) && sum_out && !pair_seen_reg) begin
            pair_reg <= sum;
        end
        if ((state_reg == ST_TREE) && sum_out && (level_reg == TREE_LEVELS)) begin
            total_reg <= sum[LANE_W-1:0];
        end
        if (product_valid) begin
            value_reg <= product;
        end
    end

    assign hold_release    = (state_reg == ST_SECOND);
    assign free_valid      = (state_reg == ST_DONE);
    assign free_slot       = slot_reg;
    assign sum_done_valid  = (state_reg == ST_DONE) && !killed_reg && !kill_mask[slot_reg];
    assign sum_done_slot   = slot_reg;
    assign sum_done_scaled = value_reg;

    wire unused_bits = |{sum_valid[`LG_UPD_LANES-1:1], recip_busy};

endmodule
