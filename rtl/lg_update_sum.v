`include "lg_defines.vh"

// Scaled sum of squares of row-wise Adagrad, one slot at a time. The slot's
// gradient words are read from the buffer at one word per cycle, squared, and
// added into four partial sums per lane that circulate in the lane's adder,
// which moves only when a square arrives, so word w always meets partial sum
// w mod 4. The partial sums are then folded pairwise, the lanes are added in
// the fixed tree, and the sum is scaled by RNE(1/dim).
module lg_update_sum (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [          `LG_NUM_USLOTS-1:0] sum_request,
    input  wire [`LG_NUM_USLOTS*`LG_DIM_W-1:0] slot_dim,
    input  wire [          `LG_NUM_USLOTS-1:0] kill_mask,
    // Gradient reads
    output wire                                rd_valid,
    output wire [                         1:0] rd_bank,
    output wire [                         6:0] rd_addr,
    input  wire                                rd_grant,
    input  wire [            4*`LG_DATA_W-1:0] rd_data,
    // RNE(s * RNE(1/dim))
    output wire                                sum_done_valid,
    output wire [             `LG_USLOT_W-1:0] sum_done_slot,
    output wire [                        31:0] sum_done_scaled
);

    localparam LANE_W = 32;
    localparam WORD_W = 7;
    localparam PARTIALS = 4;

    localparam STATE_W = 4;
    localparam [STATE_W-1:0] ST_IDLE = 4'd0;
    localparam [STATE_W-1:0] ST_RING = 4'd1;
    localparam [STATE_W-1:0] ST_PAD = 4'd2;
    localparam [STATE_W-1:0] ST_DRAIN = 4'd3;
    localparam [STATE_W-1:0] ST_PAIR = 4'd4;
    localparam [STATE_W-1:0] ST_PAIR_WAIT = 4'd5;
    localparam [STATE_W-1:0] ST_LANE_WAIT = 4'd6;
    localparam [STATE_W-1:0] ST_TREE = 4'd7;
    localparam [STATE_W-1:0] ST_SCALE = 4'd8;
    localparam [STATE_W-1:0] ST_SCALE_WAIT = 4'd9;
    localparam [STATE_W-1:0] ST_DONE = 4'd10;

    integer i;
    genvar l;

    reg [STATE_W-1:0] state_reg;
    reg [`LG_USLOT_W-1:0] slot_reg;
    reg killed_reg;
    reg [`LG_DIM_W-1:0] dim_reg;
    reg [WORD_W-1:0] words_reg;
    reg [WORD_W-1:0] padded_reg;
    reg [WORD_W-1:0] read_word_reg;
    reg [WORD_W-1:0] ring_count_reg;
    reg read_data_reg;
    reg [WORD_W-1:0] read_data_word_reg;
    reg [1:0] step_index_reg;
    reg add_busy_reg;
    reg [2:0] level_reg;
    reg [`LG_DATA_W-1:0] acc_reg;
    reg [`LG_DATA_W-1:0] hold_reg[0:PARTIALS-1];
    reg [31:0] recip_reg;
    reg recip_known_reg;
    reg [31:0] value_reg;

    // Slot choice
    wire [`LG_NUM_USLOTS-1:0] pick_grant;
    wire [`LG_USLOT_W-1:0] pick_slot;
    wire pick_any;
    wire recip_busy;
    wire pick_take = (state_reg == ST_IDLE) && pick_any && !recip_busy;

    lg_rr_arb #(
        .N    (`LG_NUM_USLOTS),
        .IDX_W(`LG_USLOT_W)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (sum_request),
        .advance    (pick_take),
        .grant      (pick_grant),
        .grant_index(pick_slot),
        .grant_valid(pick_any)
    );

    wire [    `LG_DIM_W-1:0] pick_dim = slot_dim[pick_slot*`LG_DIM_W+:`LG_DIM_W];
    wire [       WORD_W-1:0] pick_words = pick_dim[`LG_DIM_W-1:4] + {6'd0, (pick_dim[3:0] != 4'd0)};

    // Shared arithmetic
    wire [   `LG_DATA_W-1:0] product;
    wire [   `LG_DATA_W-1:0] sum;
    wire [`LG_UPD_LANES-1:0] product_valid;
    wire [`LG_UPD_LANES-1:0] sum_valid;
    wire                     product_all = &product_valid;
    wire                     sum_all = &sum_valid;
    wire                     recip_done;
    wire [             31:0] recip_value;

    // Word reads, one per cycle in word order
    wire                     read_want = (state_reg == ST_RING) && (read_word_reg != words_reg);
    wire                     read_taken = read_want && rd_grant;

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

    reg                  square_in_valid_reg;
    reg [`LG_DATA_W-1:0] square_in_reg;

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

    // Ring moves. A square always finds its partial sum at the adder output,
    // because the adder holds still between squares. The first four moves of
    // a slot add to +0, and pad moves add +0 to round the word count up to a
    // multiple of four.
    wire ring_phase = (state_reg == ST_RING) || (state_reg == ST_PAD);
    wire square_out = product_all && (state_reg == ST_RING);
    wire pad_move = (state_reg == ST_PAD) && (ring_count_reg != padded_reg);
    wire ring_move = square_out || pad_move;
    wire ring_first = (ring_count_reg < 7'd4);
    wire add_enable = !ring_phase || ring_move;

    // Fold and tree issues
    wire pair_issue = (state_reg == ST_PAIR);
    wire lane_issue = (state_reg == ST_PAIR_WAIT) && sum_all && (step_index_reg == 2'd1);
    wire tree_issue = (state_reg == ST_TREE) && !add_busy_reg;
    wire add_valid = ring_move || pair_issue || lane_issue || tree_issue;
    wire mul_valid = square_in_valid_reg || (state_reg == ST_SCALE && recip_known_reg);
    wire scale_out = product_all && (state_reg == ST_SCALE_WAIT);

    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_lane
            wire [31:0] mul_a;
            wire [31:0] mul_b;
            reg  [31:0] add_a;
            reg  [31:0] add_b;
            wire [31:0] lane_sum = sum[l*LANE_W+:LANE_W];

            if (l == 0) begin : g_scalar
                assign mul_a = square_in_valid_reg ? square_in_reg[LANE_W-1:0] : acc_reg[LANE_W-1:0];
                assign mul_b = square_in_valid_reg ? square_in_reg[LANE_W-1:0] : recip_reg;
            end else begin : g_vector
                assign mul_a = square_in_reg[l*LANE_W+:LANE_W];
                assign mul_b = square_in_reg[l*LANE_W+:LANE_W];
            end

            always @(*) begin
                case (state_reg)
                    ST_RING, ST_PAD: begin
                        add_a = ring_first ? 32'd0 : lane_sum;
                        add_b = square_out ? product[l*LANE_W+:LANE_W] : 32'd0;
                    end
                    ST_PAIR: begin
                        add_a = hold_reg[{step_index_reg[0], 1'b0}][l*LANE_W+:LANE_W];
                        add_b = hold_reg[{step_index_reg[0], 1'b1}][l*LANE_W+:LANE_W];
                    end
                    ST_PAIR_WAIT: begin
                        add_a = hold_reg[0][l*LANE_W+:LANE_W];
                        add_b = lane_sum;
                    end
                    default: begin
                        add_a = acc_reg[((2*l)%`LG_UPD_LANES)*LANE_W+:LANE_W];
                        add_b = acc_reg[((2*l+1)%`LG_UPD_LANES)*LANE_W+:LANE_W];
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
                .enable   (add_enable),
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
        .start    (pick_take),
        .in_count ({{(17 - `LG_DIM_W) {1'b0}}, pick_dim}),
        .busy     (recip_busy),
        .done     (recip_done),
        .out_recip(recip_value)
    );

    // Sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= ST_IDLE;
            slot_reg        <= {`LG_USLOT_W{1'b0}};
            killed_reg      <= 1'b0;
            read_word_reg   <= {WORD_W{1'b0}};
            ring_count_reg  <= {WORD_W{1'b0}};
            read_data_reg   <= 1'b0;
            step_index_reg  <= 2'd0;
            add_busy_reg    <= 1'b0;
            level_reg       <= 3'd0;
            recip_known_reg <= 1'b0;
        end else begin
            read_data_reg <= read_taken;
            if (kill_mask[slot_reg] && (state_reg != ST_IDLE)) begin
                killed_reg <= 1'b1;
            end
            if (recip_done) begin
                recip_known_reg <= 1'b1;
            end
            if (read_taken) begin
                read_word_reg <= read_word_reg + 1'b1;
            end
            if (ring_move) begin
                ring_count_reg <= ring_count_reg + 1'b1;
            end
            if (tree_issue) begin
                add_busy_reg <= 1'b1;
            end else if (sum_all) begin
                add_busy_reg <= 1'b0;
            end

            case (state_reg)
                ST_IDLE: begin
                    killed_reg <= 1'b0;
                    if (pick_take) begin
                        slot_reg        <= pick_slot;
                        dim_reg         <= pick_dim;
                        words_reg       <= pick_words;
                        padded_reg      <= (pick_words + 7'd3) & 7'h7C;
                        read_word_reg   <= {WORD_W{1'b0}};
                        ring_count_reg  <= {WORD_W{1'b0}};
                        level_reg       <= 3'd0;
                        recip_known_reg <= 1'b0;
                        state_reg       <= ST_RING;
                    end
                end
                ST_RING: begin
                    if ((ring_count_reg + {6'd0, square_out}) == words_reg) begin
                        state_reg <= ST_PAD;
                    end
                end
                ST_PAD: begin
                    step_index_reg <= 2'd0;
                    if (!pad_move) begin
                        state_reg <= ST_DRAIN;
                    end
                end
                ST_DRAIN: begin
                    if (sum_all) begin
                        step_index_reg <= step_index_reg + 2'd1;
                        if (step_index_reg == 2'd3) begin
                            step_index_reg <= 2'd0;
                            state_reg      <= ST_PAIR;
                        end
                    end
                end
                ST_PAIR: begin
                    step_index_reg <= step_index_reg + 2'd1;
                    if (step_index_reg[0]) begin
                        step_index_reg <= 2'd0;
                        state_reg      <= ST_PAIR_WAIT;
                    end
                end
                ST_PAIR_WAIT: begin
                    if (sum_all) begin
                        step_index_reg <= step_index_reg + 2'd1;
                        if (step_index_reg == 2'd1) begin
                            state_reg <= ST_LANE_WAIT;
                        end
                    end
                end
                ST_LANE_WAIT: begin
                    if (sum_all) begin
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
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Data registers
    always @(posedge clk) begin
        if (read_taken) begin
            read_data_word_reg <= read_word_reg;
        end
        if (state_reg == ST_DRAIN && sum_all) begin
            hold_reg[step_index_reg] <= sum;
        end
        if (state_reg == ST_PAIR_WAIT && sum_all && step_index_reg == 2'd0) begin
            hold_reg[0] <= sum;
        end
        if (sum_all && (state_reg == ST_LANE_WAIT || state_reg == ST_TREE)) begin
            acc_reg <= sum;
        end
        if (recip_done) begin
            recip_reg <= recip_value;
        end
        if (scale_out) begin
            value_reg <= product[LANE_W-1:0];
        end
    end

    assign sum_done_valid  = (state_reg == ST_DONE) && !killed_reg && !(kill_mask[slot_reg]);
    assign sum_done_slot   = slot_reg;
    assign sum_done_scaled = value_reg;

    wire unused_grant = |pick_grant;

endmodule
