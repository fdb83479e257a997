`include "lg_defines.vh"

// Step factor of row-wise Adagrad, one slot at a time. The first phase reads
// the slot's gradient words in order, squares them and adds them into 16 lane
// sums, folds the lanes in the fixed tree and scales by RNE(1/dim), which the
// reciprocal unit works out meanwhile. The second phase waits for the state
// word and computes the new state, its root, the root plus eps and the step
// lr / (root + eps). A slot that is restarted or cancelled while it is being
// worked on still runs to the end of its phase, and the result is dropped.
module lg_update_step (
    input  wire                                clk,
    input  wire                                rst_n,
    // Work offered per slot
    input  wire [          `LG_NUM_USLOTS-1:0] sum_request,
    input  wire [          `LG_NUM_USLOTS-1:0] step_request,
    input  wire [`LG_NUM_USLOTS*`LG_DIM_W-1:0] slot_dim,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_lr,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_eps,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_scaled,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_state,
    input  wire [          `LG_NUM_USLOTS-1:0] kill_mask,
    // Gradient reads
    output wire                                rd_valid,
    output wire [                         1:0] rd_bank,
    output wire [                         6:0] rd_addr,
    input  wire                                rd_grant,
    input  wire [            4*`LG_DATA_W-1:0] rd_data,
    // Scaled sum of squares, RNE(s * RNE(1/dim))
    output wire                                sum_done_valid,
    output wire [             `LG_USLOT_W-1:0] sum_done_slot,
    output wire [                        31:0] sum_done_scaled,
    // New state and step factor
    output wire                                step_done_valid,
    output wire [             `LG_USLOT_W-1:0] step_done_slot,
    output wire [                        31:0] step_done_state,
    output wire [                        31:0] step_done_factor
);

    localparam LANE_W = 32;
    localparam WORD_W = 7;
    localparam DEPTH = 2;

    localparam STATE_W = 4;
    localparam [STATE_W-1:0] ST_IDLE = 4'd0;
    localparam [STATE_W-1:0] ST_SQUARES = 4'd1;
    localparam [STATE_W-1:0] ST_TREE = 4'd2;
    localparam [STATE_W-1:0] ST_SCALE = 4'd3;
    localparam [STATE_W-1:0] ST_SCALE_WAIT = 4'd4;
    localparam [STATE_W-1:0] ST_STATE_ADD = 4'd5;
    localparam [STATE_W-1:0] ST_ROOT = 4'd6;
    localparam [STATE_W-1:0] ST_EPS_ADD = 4'd7;
    localparam [STATE_W-1:0] ST_DIVIDE = 4'd8;
    localparam [STATE_W-1:0] ST_DONE = 4'd9;

    integer i;
    genvar l;

    reg [    STATE_W-1:0] state_reg;
    reg [`LG_USLOT_W-1:0] slot_reg;
    reg                   killed_reg;
    reg [  `LG_DIM_W-1:0] dim_reg;
    reg [     WORD_W-1:0] words_reg;
    reg [     WORD_W-1:0] read_word_reg;
    reg [     WORD_W-1:0] added_word_reg;
    reg [            1:0] credit_used_reg;
    reg                   read_data_reg;
    reg [     WORD_W-1:0] read_data_word_reg;
    reg                   add_busy_reg;
    reg [            2:0] level_reg;
    reg [ `LG_DATA_W-1:0] acc_reg;
    reg [ `LG_DATA_W-1:0] square_reg         [0:DEPTH-1];
    reg [            1:0] square_count_reg;
    reg [           31:0] recip_reg;
    reg                   recip_known_reg;
    reg [           31:0] value_reg;
    reg [           31:0] state_value_reg;
    reg                   step_phase_reg;
    reg                   unit_started_reg;

    // Slot choice: a pending step factor first, it is short and may unblock a write
    reg [`LG_USLOT_W-1:0] pick_slot;
    reg                   pick_step;
    reg                   pick_any;

    always @(*) begin
        pick_slot = {`LG_USLOT_W{1'b0}};
        pick_step = 1'b0;
        pick_any  = 1'b0;
        for (i = `LG_NUM_USLOTS - 1; i >= 0; i = i - 1) begin
            if (sum_request[i]) begin
                pick_slot = i[`LG_USLOT_W-1:0];
                pick_any  = 1'b1;
            end
        end
        for (i = `LG_NUM_USLOTS - 1; i >= 0; i = i - 1) begin
            if (step_request[i]) begin
                pick_slot = i[`LG_USLOT_W-1:0];
                pick_step = 1'b1;
                pick_any  = 1'b1;
            end
        end
    end

    wire [`LG_DIM_W-1:0] pick_dim = slot_dim[pick_slot*`LG_DIM_W+:`LG_DIM_W];
    wire [31:0] lr = slot_lr[slot_reg*32+:32];
    wire [31:0] eps = slot_eps[slot_reg*32+:32];
    wire [31:0] scaled = slot_scaled[slot_reg*32+:32];
    wire [31:0] state_in = slot_state[slot_reg*32+:32];

    // Shared arithmetic
    wire [`LG_DATA_W-1:0] product;
    wire [`LG_DATA_W-1:0] sum;
    wire [`LG_UPD_LANES-1:0] product_valid;
    wire [`LG_UPD_LANES-1:0] sum_valid;
    wire product_all = &product_valid;
    wire sum_all = &sum_valid;
    wire recip_busy;
    wire recip_done;
    wire [31:0] recip_value;
    wire root_busy;
    wire root_done;
    wire [31:0] root_value;
    wire divide_busy;
    wire divide_done;
    wire [31:0] divide_value;

    // Squares: reads run ahead of the adder by at most two words
    wire squaring = (state_reg == ST_SQUARES);
    wire read_want = squaring && (read_word_reg != words_reg) && ({1'b0, credit_used_reg} < DEPTH);
    wire read_taken = read_want && rd_grant;
    wire add_take = squaring && !add_busy_reg && (square_count_reg != 2'd0);

    assign rd_valid = read_want;
    assign rd_bank  = read_word_reg[1:0];
    assign rd_addr  = {slot_reg, read_word_reg[5:2]};

    // Lanes past the row's end square as +0, which leaves the sums as they are
    wire [ `LG_DIM_W-1:0] lanes_left = dim_reg - {read_data_word_reg, 4'd0};
    reg  [`LG_DATA_W-1:0] read_masked;
    reg  [`LG_DATA_W-1:0] read_word_data;

    always @(*) begin
        read_word_data = rd_data[read_data_word_reg[1:0]*`LG_DATA_W+:`LG_DATA_W];
        for (i = 0; i < `LG_UPD_LANES; i = i + 1) begin
            read_masked[i*LANE_W+:LANE_W] = (i < lanes_left) ? read_word_data[i*LANE_W+:LANE_W] :
                32'd0;
        end
    end

    reg                   square_in_valid_reg;
    reg  [`LG_DATA_W-1:0] square_in_reg;
    wire                  square_out = product_all && squaring;
    wire                  scale_out = product_all && (state_reg == ST_SCALE_WAIT);

    always @(posedge clk) begin
        if (!rst_n) begin
            square_in_valid_reg <= 1'b0;
        end else begin
            square_in_valid_reg <= read_data_reg;
        end
        if (read_data_reg) begin
            square_in_reg <= read_masked;
        end
    end

    // Operand selection
    wire mul_valid = square_in_valid_reg || (state_reg == ST_SCALE && recip_known_reg);
    wire add_valid = add_take || (state_reg == ST_TREE && !add_busy_reg) ||
        ((state_reg == ST_STATE_ADD || state_reg == ST_EPS_ADD) && !add_busy_reg);

    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_lane
            wire [31:0] mul_a;
            wire [31:0] mul_b;
            reg  [31:0] add_a;
            reg  [31:0] add_b;

            if (l == 0) begin : g_scalar
                assign mul_a = square_in_valid_reg ? square_in_reg[LANE_W-1:0] : acc_reg[LANE_W-1:0];
                assign mul_b = square_in_valid_reg ? square_in_reg[LANE_W-1:0] : recip_reg;
            end else begin : g_vector
                assign mul_a = square_in_reg[l*LANE_W+:LANE_W];
                assign mul_b = square_in_reg[l*LANE_W+:LANE_W];
            end

            always @(*) begin
                case (state_reg)
                    ST_TREE: begin
                        add_a = acc_reg[((2*l)%`LG_UPD_LANES)*LANE_W+:LANE_W];
                        add_b = acc_reg[((2*l+1)%`LG_UPD_LANES)*LANE_W+:LANE_W];
                    end
                    ST_STATE_ADD: begin
                        add_a = state_in;
                        add_b = scaled;
                    end
                    ST_EPS_ADD: begin
                        add_a = value_reg;
                        add_b = eps;
                    end
                    default: begin
                        add_a = acc_reg[l*LANE_W+:LANE_W];
                        add_b = square_reg[0][l*LANE_W+:LANE_W];
                    end
                endcase
            end

            lg_fp_mul_pipe u_mul (
                .clk        (clk),
                .rst_n      (rst_n),
                .enable     (1'b1),
                .in_valid   (mul_valid),
                .in_a       (mul_a),
                .in_b       (mul_b),
                .out_valid  (product_valid[l]),
                .out_product(product[l*LANE_W+:LANE_W])
            );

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

    lg_fp_recip u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (state_reg == ST_IDLE && pick_any && !pick_step && !recip_busy),
        .in_count ({{(17 - `LG_DIM_W) {1'b0}}, pick_dim}),
        .busy     (recip_busy),
        .done     (recip_done),
        .out_recip(recip_value)
    );

    lg_fp_sqrt u_root (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (state_reg == ST_ROOT && !unit_started_reg && !root_busy),
        .in_a    (value_reg),
        .busy    (root_busy),
        .done    (root_done),
        .out_root(root_value)
    );

    lg_fp_div u_divide (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (state_reg == ST_DIVIDE && !unit_started_reg && !divide_busy),
        .in_a        (lr),
        .in_b        (value_reg),
        .busy        (divide_busy),
        .done        (divide_done),
        .out_quotient(divide_value)
    );

    // Sequence
    wire sums_complete = (added_word_reg == words_reg) && !add_busy_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            slot_reg         <= {`LG_USLOT_W{1'b0}};
            killed_reg       <= 1'b0;
            read_word_reg    <= {WORD_W{1'b0}};
            added_word_reg   <= {WORD_W{1'b0}};
            credit_used_reg  <= 2'd0;
            read_data_reg    <= 1'b0;
            add_busy_reg     <= 1'b0;
            level_reg        <= 3'd0;
            square_count_reg <= 2'd0;
            recip_known_reg  <= 1'b0;
            step_phase_reg   <= 1'b0;
            unit_started_reg <= 1'b0;
        end else begin
            // The root and the divide start once on entry to their state
            if ((state_reg == ST_ROOT && root_done) || (state_reg == ST_DIVIDE && divide_done)) begin
                unit_started_reg <= 1'b0;
            end else if (state_reg == ST_ROOT || state_reg == ST_DIVIDE) begin
                unit_started_reg <= 1'b1;
            end
            read_data_reg <= read_taken;
            if (kill_mask[slot_reg] && (state_reg != ST_IDLE)) begin
                killed_reg <= 1'b1;
            end
            if (recip_done) begin
                recip_known_reg <= 1'b1;
            end

            // Square buffer and read credits
            case ({
                square_out, add_take
            })
                2'b10:   square_count_reg <= square_count_reg + 1'b1;
                2'b01:   square_count_reg <= square_count_reg - 1'b1;
                default: ;
            endcase
            case ({
                read_taken, add_take
            })
                2'b10:   credit_used_reg <= credit_used_reg + 1'b1;
                2'b01:   credit_used_reg <= credit_used_reg - 1'b1;
                default: ;
            endcase
            if (read_taken) begin
                read_word_reg <= read_word_reg + 1'b1;
            end
            if (add_valid) begin
                add_busy_reg <= 1'b1;
            end else if (sum_all) begin
                add_busy_reg <= 1'b0;
            end

            case (state_reg)
                ST_IDLE: begin
                    killed_reg <= 1'b0;
                    if (pick_any) begin
                        slot_reg <= pick_slot;
                        dim_reg <= pick_dim;
                        words_reg <= pick_dim[`LG_DIM_W-1:4] + {6'd0, (pick_dim[3:0] != 4'd0)};
                        read_word_reg <= {WORD_W{1'b0}};
                        added_word_reg <= {WORD_W{1'b0}};
                        level_reg <= 3'd0;
                        recip_known_reg <= 1'b0;
                        step_phase_reg <= pick_step;
                        state_reg <= pick_step ? ST_STATE_ADD : ST_SQUARES;
                    end
                end
                ST_SQUARES: begin
                    if (sum_all) begin
                        added_word_reg <= added_word_reg + 1'b1;
                    end
                    if (sums_complete) begin
                        state_reg <= ST_TREE;
                    end
                end
                ST_TREE: begin
                    if (sum_all) begin
                        level_reg <= level_reg + 1'b1;
                        if (level_reg == 3'd3) begin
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
                    if (scale_out) begin
                        state_reg <= ST_DONE;
                    end
                end
                ST_STATE_ADD: begin
                    if (sum_all) begin
                        state_reg <= ST_ROOT;
                    end
                end
                ST_ROOT: begin
                    if (root_done) begin
                        state_reg <= ST_EPS_ADD;
                    end
                end
                ST_EPS_ADD: begin
                    if (sum_all) begin
                        state_reg <= ST_DIVIDE;
                    end
                end
                ST_DIVIDE: begin
                    if (divide_done) begin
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
        if (state_reg == ST_IDLE) begin
            acc_reg <= {`LG_DATA_W{1'b0}};
        end else if (sum_all && (state_reg == ST_SQUARES || state_reg == ST_TREE)) begin
            acc_reg <= sum;
        end
        if (read_taken) begin
            read_data_word_reg <= read_word_reg;
        end
        if (add_take) begin
            square_reg[0] <= (square_count_reg == 2'd2) ? square_reg[1] : product;
            if (square_out && (square_count_reg == 2'd2)) begin
                square_reg[1] <= product;
            end
        end else if (square_out) begin
            if (square_count_reg == 2'd0) begin
                square_reg[0] <= product;
            end else begin
                square_reg[1] <= product;
            end
        end
        if (recip_done) begin
            recip_reg <= recip_value;
        end
        if (scale_out) begin
            value_reg <= product[LANE_W-1:0];
        end
        if (sum_all && state_reg == ST_STATE_ADD) begin
            value_reg       <= sum[LANE_W-1:0];
            state_value_reg <= sum[LANE_W-1:0];
        end
        if (root_done) begin
            value_reg <= root_value;
        end
        if (sum_all && state_reg == ST_EPS_ADD) begin
            value_reg <= sum[LANE_W-1:0];
        end
        if (divide_done) begin
            value_reg <= divide_value;
        end
    end

    wire finished = (state_reg == ST_DONE) && !killed_reg && !(kill_mask[slot_reg]);

    assign sum_done_valid   = finished && !step_phase_reg;
    assign sum_done_slot    = slot_reg;
    assign sum_done_scaled  = value_reg;
    assign step_done_valid  = finished && step_phase_reg;
    assign step_done_slot   = slot_reg;
    assign step_done_state  = state_value_reg;
    assign step_done_factor = value_reg;

endmodule
