`include "lg_defines.vh"

// Turns the groups of one readout into 64-byte beats. The result is converted
// to BF16 when asked, cut into 64-byte pieces and shifted to the start offset
// of its address, so each beat joins the tail of the previous piece with the
// head of the next.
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

    reg                     busy_reg;
    reg  [             5:0] offset_reg;
    reg  [             6:0] pieces_reg;
    reg  [             6:0] beats_reg;
    reg  [             5:0] end_reg;
    reg                     bf16_reg;
    reg  [             6:0] index_reg;
    reg  [             1:0] piece_reg;
    reg  [  `LG_DATA_W-1:0] prev_reg;

    // BF16 form of the group
    wire [`LG_LANES*16-1:0] bf16_data;

    genvar g;
    generate
        for (g = 0; g < `LG_LANES; g = g + 1) begin : g_bf16
            lg_fp_fp32_to_bf16 u_bf16 (
                .in_value (ro_data[g*32+:32]),
                .out_value(bf16_data[g*16+:16])
            );
        end
    endgenerate

    wire need_piece = (index_reg < pieces_reg);
    wire [1:0] group_last_piece = bf16_reg ? 2'd1 : 2'd3;
    wire [`LG_DATA_W-1:0] piece = bf16_reg ? bf16_data[piece_reg[0]*`LG_DATA_W+:`LG_DATA_W] :
                                             ro_data[piece_reg*`LG_DATA_W+:`LG_DATA_W];
    wire [`LG_DATA_W-1:0] current = need_piece ? piece : {`LG_DATA_W{1'b0}};
    wire push = beat_valid && beat_ready;
    wire group_done = (piece_reg == group_last_piece) || (index_reg == pieces_reg - 1'b1);

    // Word shift by the start offset
    wire [31:0] shift = {28'd0, offset_reg[5:2]};
    always @(*) begin : p_shift
        integer j;

        for (j = 0; j < WORDS; j = j + 1) begin
            if (j >= shift) begin
                beat_data[j*32+:32] = current[(j-shift)*32+:32];
            end else begin
                beat_data[j*32+:32] = prev_reg[(WORDS+j-shift)*32+:32];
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
            offset_reg <= start_offset;
            pieces_reg <= pieces;
            beats_reg  <= start_beats;
            end_reg    <= end_low;
            bf16_reg   <= start_bf16;
            prev_reg   <= {`LG_DATA_W{1'b0}};
        end else if (push) begin
            prev_reg <= current;
        end
    end

endmodule
