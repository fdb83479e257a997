`include "lg_defines.vh"

// Sum of squares of row-wise Adagrad. A slot's gradient words are read from
// the buffer at one word per cycle, squared, and added into four partial sums
// per lane that circulate in the lane's adder, which moves only when a square
// arrives, so word w always meets partial sum w mod 4. The four sums leave the
// ring on the next slot's first moves and go to lg_update_fold, which folds,
// adds and scales them while the ring takes the next slot's words.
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
    localparam MUL_STAGES = 3;
    localparam SLOTS = `LG_NUM_USLOTS;

    integer i;
    genvar l;

    // Word issue state of the slot being read
    reg issue_active_reg;
    reg issue_parity_reg;
    reg [`LG_USLOT_W-1:0] issue_slot_reg;
    reg [`LG_DIM_W-1:0] issue_dim_reg;
    reg [WORD_W-1:0] issue_words_reg;
    reg [WORD_W-1:0] issue_padded_reg;
    reg [WORD_W-1:0] issue_word_reg;

    // Slots picked and not yet taken by the fold, two at most, by parity
    reg [`LG_USLOT_W-1:0] owner_slot_reg[0:1];
    reg [`LG_DIM_W-1:0] owner_dim_reg[0:1];
    reg [1:0] owner_killed_reg;
    reg [SLOTS-1:0] owned_reg;
    reg [1:0] pending_reg;

    // Ring drain into the hold registers
    reg [2:0] drain_left_reg;
    reg drain_parity_reg;
    reg fresh_reg;
    reg hold_full_reg;
    reg hold_parity_reg;
    reg [`LG_DATA_W-1:0] hold_reg[0:PARTIALS-1];

    wire fold_release;
    wire fold_free_valid;
    wire [`LG_USLOT_W-1:0] fold_free_slot;

    // Slot choice
    wire [SLOTS-1:0] pick_grant;
    wire [`LG_USLOT_W-1:0] pick_slot;
    wire pick_any;
    wire pick_take = !issue_active_reg && (pending_reg < 2'd2) && !hold_full_reg && pick_any;

    lg_rr_arb #(
        .N    (SLOTS),
        .IDX_W(`LG_USLOT_W)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (sum_request & ~owned_reg),
        .advance    (pick_take),
        .grant      (pick_grant),
        .grant_index(pick_slot),
        .grant_valid(pick_any)
    );

    wire [`LG_DIM_W-1:0] pick_dim = slot_dim[pick_slot*`LG_DIM_W+:`LG_DIM_W];
    wire [   WORD_W-1:0] pick_words = pick_dim[`LG_DIM_W-1:4] + {6'd0, (pick_dim[3:0] != 4'd0)};
    wire                 next_parity = !issue_parity_reg;

    // Word issue. Words past the row's last are pads that read nothing and
    // square as +0, so every slot makes a multiple of four moves.
    wire                 issue_pad = (issue_word_reg >= issue_words_reg);
    wire                 issue_go = issue_active_reg && (issue_pad || rd_grant);
    wire                 issue_end = issue_go && ((issue_word_reg + 1'b1) == issue_padded_reg);

    assign rd_valid = issue_active_reg && !issue_pad;
    assign rd_bank  = issue_word_reg[1:0];
    assign rd_addr  = {issue_slot_reg, issue_word_reg[5:2]};

    // Read stage
    reg                 read_valid_reg;
    reg                 read_pad_reg;
    reg [   WORD_W-1:0] read_word_reg;
    reg [`LG_DIM_W-1:0] read_dim_reg;
    reg                 read_first_reg;
    reg                 read_last_reg;
    reg                 read_parity_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= issue_go;
        end
        if (issue_go) begin
            read_pad_reg    <= issue_pad;
            read_word_reg   <= issue_word_reg;
            read_dim_reg    <= issue_dim_reg;
            read_first_reg  <= (issue_word_reg < 7'd4);
            read_last_reg   <= issue_end;
            read_parity_reg <= issue_parity_reg;
        end
    end

    // Lanes past the row's end square as +0, which leaves the sums as they are
    wire [ `LG_DIM_W-1:0] lanes_left = read_dim_reg - {read_word_reg, 4'd0};
    reg  [`LG_DATA_W-1:0] read_masked;
    reg  [`LG_DATA_W-1:0] read_word_data;

    always @(*) begin
        read_word_data = rd_data[read_word_reg[1:0]*`LG_DATA_W+:`LG_DATA_W];
        for (i = 0; i < `LG_UPD_LANES; i = i + 1) begin
            read_masked[i*LANE_W+:LANE_W] = (!read_pad_reg && (i < lanes_left)) ?
                read_word_data[i*LANE_W+:LANE_W] : 32'd0;
        end
    end

    // Square stage, with the word's tags beside the multiplier
    reg                  square_valid_reg;
    reg [`LG_DATA_W-1:0] square_in_reg;
    reg [  MUL_STAGES:0] tag_first_reg;
    reg [  MUL_STAGES:0] tag_last_reg;
    reg [  MUL_STAGES:0] tag_parity_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            square_valid_reg <= 1'b0;
        end else begin
            square_valid_reg <= read_valid_reg;
        end
        if (read_valid_reg) begin
            square_in_reg <= read_masked;
        end
        tag_first_reg  <= {tag_first_reg[MUL_STAGES-1:0], read_first_reg};
        tag_last_reg   <= {tag_last_reg[MUL_STAGES-1:0], read_last_reg};
        tag_parity_reg <= {tag_parity_reg[MUL_STAGES-1:0], read_parity_reg};
    end

    wire [`LG_DATA_W-1:0] product;
    wire [`LG_DATA_W-1:0] ring_sum;
    wire [`LG_UPD_LANES-1:0] product_valid;
    wire [`LG_UPD_LANES-1:0] ring_valid;

    // Ring moves. A square move of a slot's first four words adds to +0. A
    // drain move adds +0 to +0 and only pushes the finished sums out, which is
    // allowed before the next slot's first move and never after it, because
    // an extra move would put that slot's words in the wrong partial sums.
    wire square_out = product_valid[0];
    wire move_first = tag_first_reg[MUL_STAGES];
    wire move_last = square_out && tag_last_reg[MUL_STAGES];
    wire move_parity = tag_parity_reg[MUL_STAGES];
    wire drain_move = !square_out && fresh_reg && (drain_left_reg != 3'd0) && !hold_full_reg;
    wire ring_move = square_out || drain_move;
    wire pop = ring_move && (drain_left_reg != 3'd0);
    wire pop_end = pop && (drain_left_reg == 3'd1);
    wire [1:0] pop_index = 2'd0 - drain_left_reg[1:0];

    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_lane
            wire [31:0] lane_sum = ring_sum[l*LANE_W+:LANE_W];
            wire [31:0] square = product[l*LANE_W+:LANE_W];

            lg_fp_mul_pipe u_mul (
                .clk        (clk),
                .rst_n      (rst_n),
                .enable     (1'b1),
                .in_valid   (square_valid_reg),
                .in_a       (square_in_reg[l*LANE_W+:LANE_W]),
                .in_b       (square_in_reg[l*LANE_W+:LANE_W]),
                .out_valid  (product_valid[l]),
                .out_product(product[l*LANE_W+:LANE_W])
            );

            lg_fp_add_pipe u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .enable   (ring_move),
                .in_valid (1'b1),
                .in_a     ((square_out && !move_first) ? lane_sum : 32'd0),
                .in_b     (square_out ? square : 32'd0),
                .out_valid(ring_valid[l]),
                .out_sum  (ring_sum[l*LANE_W+:LANE_W])
            );
        end
    endgenerate

    // Sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            issue_active_reg <= 1'b0;
            issue_parity_reg <= 1'b0;
            issue_word_reg   <= {WORD_W{1'b0}};
            owner_killed_reg <= 2'b00;
            owned_reg        <= {SLOTS{1'b0}};
            pending_reg      <= 2'd0;
            drain_left_reg   <= 3'd0;
            drain_parity_reg <= 1'b0;
            fresh_reg        <= 1'b1;
            hold_full_reg    <= 1'b0;
            hold_parity_reg  <= 1'b0;
        end else begin
            if (issue_go) begin
                issue_word_reg <= issue_word_reg + 1'b1;
            end
            if (issue_end) begin
                issue_active_reg <= 1'b0;
            end

            if (pick_take) begin
                issue_active_reg              <= 1'b1;
                issue_parity_reg              <= next_parity;
                issue_slot_reg                <= pick_slot;
                issue_dim_reg                 <= pick_dim;
                issue_words_reg               <= pick_words;
                issue_padded_reg              <= (pick_words + 7'd3) & 7'h7C;
                issue_word_reg                <= {WORD_W{1'b0}};
                owner_slot_reg[next_parity]   <= pick_slot;
                owner_dim_reg[next_parity]    <= pick_dim;
                owner_killed_reg[next_parity] <= kill_mask[pick_slot];
            end

            // A slot killed on its way still runs, and its sum is dropped
            for (i = 0; i < 2; i = i + 1) begin
                if (kill_mask[owner_slot_reg[i]] && !(pick_take && (next_parity == i[0]))) begin
                    owner_killed_reg[i] <= 1'b1;
                end
            end

            for (i = 0; i < SLOTS; i = i + 1) begin
                if (pick_take && (pick_slot == i[`LG_USLOT_W-1:0])) begin
                    owned_reg[i] <= 1'b1;
                end else if (fold_free_valid && (fold_free_slot == i[`LG_USLOT_W-1:0])) begin
                    owned_reg[i] <= 1'b0;
                end
            end

            pending_reg <= pending_reg + {1'b0, pick_take} - {1'b0, pop_end};

            if (move_last) begin
                fresh_reg <= 1'b1;
            end else if (square_out) begin
                fresh_reg <= 1'b0;
            end

            if (move_last) begin
                drain_left_reg   <= 3'd4;
                drain_parity_reg <= move_parity;
            end else if (pop) begin
                drain_left_reg <= drain_left_reg - 1'b1;
            end

            if (pop_end) begin
                hold_full_reg   <= 1'b1;
                hold_parity_reg <= drain_parity_reg;
            end else if (fold_release) begin
                hold_full_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (pop) begin
            hold_reg[pop_index] <= ring_sum;
        end
    end

    // Fold, lane tree and scale
    lg_update_fold u_fold (
        .clk            (clk),
        .rst_n          (rst_n),
        .take_valid     (hold_full_reg),
        .take_slot      (owner_slot_reg[hold_parity_reg]),
        .take_dim       (owner_dim_reg[hold_parity_reg]),
        .take_killed    (owner_killed_reg[hold_parity_reg]),
        .hold_release   (fold_release),
        .hold_0         (hold_reg[0]),
        .hold_1         (hold_reg[1]),
        .hold_2         (hold_reg[2]),
        .hold_3         (hold_reg[3]),
        .kill_mask      (kill_mask),
        .free_valid     (fold_free_valid),
        .free_slot      (fold_free_slot),
        .sum_done_valid (sum_done_valid),
        .sum_done_slot  (sum_done_slot),
        .sum_done_scaled(sum_done_scaled)
    );

    wire unused_bits = |{pick_grant, product_valid[`LG_UPD_LANES-1:1], ring_valid};

endmodule
