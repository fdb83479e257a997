`include "lg_defines.vh"

// Turns the groups of one readout into 64-byte beats. Each beat is one piece
// of the group (a quarter in FP32, or a half converted to BF16), rotated by
// the word offset of the start address, with the words below the offset
// taken from the previous piece. All selects are one-hot registers, and the
// rotation is a rotate by up to three words followed by a rotate by fours, so
// each output bit is a few levels of AND-OR.
module lg_output_pack (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [                5:0] start_offset,
    input  wire [               12:0] start_bytes,
    input  wire [                6:0] start_beats,
    input  wire                       start_bf16,
    input  wire                       ro_valid,
    output wire                       ro_ready,
    input  wire [`LG_LANE_DATA_W-1:0] ro_data,
    output wire                       beat_valid,
    input  wire                       beat_ready,
    output reg  [     `LG_DATA_W-1:0] beat_data,
    output wire [     `LG_STRB_W-1:0] beat_strb,
    output wire [                6:0] beat_index,
    output wire                       beat_final
);

    localparam WORDS = `LG_DATA_W / 32;
    localparam HALF_W = `LG_LANE_DATA_W / 2;
    localparam TAIL_W = `LG_DATA_W - 32;
    localparam DATA_W = `LG_DATA_W;

    reg busy_reg;
    reg [5:0] offset_reg;
    reg [6:0] pieces_reg;
    reg [6:0] beats_reg;
    reg [5:0] end_reg;
    reg bf16_reg;
    reg [6:0] index_reg;
    reg [1:0] piece_reg;

    // One-hot selects of the beat in progress, set one beat ahead
    reg [1:0] half_select_reg;
    reg [2:0] piece_select_reg;

    // Rotation selects and merge mask, fixed for the readout. The previous
    // piece is kept rotated, so the merge is one 2:1 choice per word.
    reg [3:0] rotate_low_reg;
    reg [3:0] rotate_high_reg;
    reg [WORDS-2:0] keep_reg;
    reg [TAIL_W-1:0] prev_reg;

    wire need_piece = (index_reg < pieces_reg);
    wire [1:0] group_last_piece = bf16_reg ? 2'd1 : 2'd3;
    wire push = beat_valid && beat_ready;
    wire group_done = (piece_reg == group_last_piece) || (index_reg == pieces_reg - 1'b1);

    // Half of the group that holds the piece
    wire [HALF_W-1:0] half_data = ({HALF_W{half_select_reg[0]}} & ro_data[0+:HALF_W]) |
                                  ({HALF_W{half_select_reg[1]}} & ro_data[HALF_W+:HALF_W]);

    // A BF16 piece is a whole half, and an FP32 piece a quarter
    wire [DATA_W-1:0] bf16_piece;

    genvar g;
    generate
        for (g = 0; g < HALF_W / 32; g = g + 1) begin : g_bf16
            lg_fp_fp32_to_bf16 u_bf16 (
                .in_value (half_data[g*32+:32]),
                .out_value(bf16_piece[g*16+:16])
            );
        end
    endgenerate

    wire [DATA_W-1:0] current = ({DATA_W{piece_select_reg[0]}} & half_data[0+:DATA_W]) |
                                ({DATA_W{piece_select_reg[1]}} & half_data[DATA_W+:DATA_W]) |
                                ({DATA_W{piece_select_reg[2]}} & bf16_piece);

    // Word rotation by the start offset, by up to three words and then by fours
    reg [DATA_W-1:0] near;
    reg [DATA_W-1:0] rotated;

    always @(*) begin : p_rotate_low
        integer j;
        integer k;

        near = {DATA_W{1'b0}};
        for (j = 0; j < WORDS; j = j + 1) begin
            for (k = 0; k < 4; k = k + 1) begin
                near[j*32+:32] = near[j*32+:32] |
                                 ({32{rotate_low_reg[k]}} & current[((j+WORDS-k)%WORDS)*32+:32]);
            end
        end
    end

    always @(*) begin : p_rotate_high
        integer j;
        integer k;

        rotated = {DATA_W{1'b0}};
        for (j = 0; j < WORDS; j = j + 1) begin
            for (k = 0; k < 4; k = k + 1) begin
                rotated[j*32+:32] = rotated[j*32+:32] |
                                    ({32{rotate_high_reg[k]}} & near[((j+WORDS-4*k)%WORDS)*32+:32]);
            end
        end
    end

    // Words below the offset come from the previous piece
    always @(*) begin : p_merge
        integer j;

        beat_data = rotated;
        for (j = 0; j < WORDS - 1; j = j + 1) begin
            if (!keep_reg[j]) begin
                beat_data[j*32+:32] = prev_reg[j*32+:32];
            end
        end
    end

    // Strobes of the first and last beats
    wire [`LG_STRB_W-1:0] first_strb = {`LG_STRB_W{1'b1}} << offset_reg;
    wire [`LG_STRB_W-1:0] last_strb = (end_reg == 6'd0) ? {`LG_STRB_W{1'b1}} :
                                      ~({`LG_STRB_W{1'b1}} << end_reg);

    assign beat_final = (index_reg == beats_reg - 1'b1);
    assign beat_strb  = ((index_reg == 7'd0) ? first_strb : {`LG_STRB_W{1'b1}}) &
                        (beat_final ? last_strb : {`LG_STRB_W{1'b1}});
    assign beat_valid = busy_reg && (!need_piece || ro_valid);
    assign beat_index = index_reg;
    assign ro_ready = push && need_piece && group_done;

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg  <= 1'b0;
            index_reg <= 7'd0;
            piece_reg <= 2'd0;
        end else if (start) begin
            busy_reg  <= 1'b1;
            index_reg <= 7'd0;
            piece_reg <= 2'd0;
        end else if (push) begin
            index_reg <= index_reg + 1'b1;
            piece_reg <= group_done ? 2'd0 : piece_reg + 1'b1;
            if (beat_final) begin
                busy_reg <= 1'b0;
            end
        end
    end

    wire [5:0] end_low = start_offset + start_bytes[5:0];
    wire [6:0] pieces = start_bytes[12:6] + {6'd0, |start_bytes[5:0]};

    always @(posedge clk) begin
        if (start) begin
            offset_reg      <= start_offset;
            pieces_reg      <= pieces;
            beats_reg       <= start_beats;
            end_reg         <= end_low;
            bf16_reg        <= start_bf16;
            rotate_low_reg  <= 4'b0001 << start_offset[3:2];
            rotate_high_reg <= 4'b0001 << start_offset[5:4];
            keep_reg        <= {(WORDS - 1) {1'b1}} << start_offset[5:2];
            prev_reg        <= {TAIL_W{1'b0}};
        end else if (push) begin
            prev_reg <= rotated[TAIL_W-1:0];
        end
    end

    // Selects of the next beat, from the index and piece it will have
    wire [6:0] next_index = start ? 7'd0 : index_reg + 1'b1;
    wire [1:0] next_piece = (start || group_done) ? 2'd0 : piece_reg + 1'b1;
    wire [6:0] next_pieces = start ? pieces : pieces_reg;
    wire       next_bf16 = start ? start_bf16 : bf16_reg;
    wire       next_need = (next_index < next_pieces);

    always @(posedge clk) begin
        if (!rst_n) begin
            half_select_reg  <= 2'b00;
            piece_select_reg <= 3'b000;
        end else if (start || push) begin
            half_select_reg <= (next_bf16 ? next_piece[0] : next_piece[1]) ? 2'b10 : 2'b01;
            piece_select_reg <= {
                next_need && next_bf16,
                next_need && !next_bf16 && next_piece[0],
                next_need && !next_bf16 && !next_piece[0]
            };
        end
    end

endmodule
