`include "lg_defines.vh"

// Write-out of an updated row. The row's words are read in order and turned
// into 64-byte vectors in the table format (one word per vector for FP32, two
// for BF16 and FP16). Memory beat b is made of vectors b-1 and b, shifted so
// that element 0 sits at the row's byte offset, with the strobe on the row's
// bytes only.
module lg_update_pack (
    input  wire                    clk,
    input  wire                    rst_n,
    // Row to write
    input  wire                    start_valid,
    output wire                    start_ready,
    input  wire [ `LG_USLOT_W-1:0] start_slot,
    input  wire [   `LG_FMT_W-1:0] start_format,
    input  wire [             5:0] start_offset,
    input  wire [   `LG_DIM_W-1:0] start_dim,
    // Buffer reads
    output wire                    rd_valid,
    output wire [             1:0] rd_bank,
    output wire [             6:0] rd_addr,
    input  wire                    rd_grant,
    input  wire [4*`LG_DATA_W-1:0] rd_data,
    // Beats
    output wire                    dw_valid,
    input  wire                    dw_ready,
    output wire [  `LG_DATA_W-1:0] dw_data,
    output wire [  `LG_STRB_W-1:0] dw_strb,
    output wire                    dw_last
);

    localparam LANE_W = 32;
    localparam HALF_W = 16;
    localparam HALVES = 32;
    localparam BYTE_W = 13;

    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_READ = 2'd1;
    localparam [STATE_W-1:0] ST_WAIT = 2'd2;
    localparam [STATE_W-1:0] ST_OUT = 2'd3;

    genvar l;

    reg  [    STATE_W-1:0] state_reg;
    reg  [`LG_USLOT_W-1:0] slot_reg;
    reg                    wide_reg;
    reg                    fp16_reg;
    reg  [            5:0] offset_reg;
    reg  [     BYTE_W-1:0] bytes_reg;
    reg  [            6:0] beats_reg;
    reg  [            6:0] beat_reg;
    reg                    second_reg;
    reg  [ `LG_DATA_W-1:0] vector_reg;
    reg  [ `LG_DATA_W-1:0] previous_reg;
    reg                    out_valid_reg;
    reg  [ `LG_DATA_W-1:0] out_data_reg;
    reg  [ `LG_STRB_W-1:0] out_strb_reg;
    reg                    out_last_reg;

    // Row size and beat count at the start
    wire                   start_wide = (start_format == `LG_FMT_FP32);
    wire [     BYTE_W-1:0] start_bytes = start_wide ? {start_dim, 2'b00} : {1'b0, start_dim, 1'b0};
    wire [     BYTE_W-1:0] start_span = start_bytes + {7'd0, start_offset};
    wire [            6:0] start_beats = start_span[BYTE_W-1:6] + {6'd0, (start_span[5:0] != 6'd0)};

    // Word read for the vector in hand
    wire [            5:0] word = wide_reg ? beat_reg[5:0] : {beat_reg[4:0], second_reg};

    assign rd_valid = (state_reg == ST_READ);
    assign rd_bank  = word[1:0];
    assign rd_addr  = {slot_reg, word[5:2]};

    // Word to table format
    wire [`LG_DATA_W-1:0] read_word = rd_data[word[1:0]*`LG_DATA_W+:`LG_DATA_W];
    wire [         255:0] narrow;

    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_narrow
            wire [15:0] bf16;
            wire [15:0] fp16;

            lg_fp_fp32_to_bf16 u_bf16 (
                .in_value (read_word[l*LANE_W+:LANE_W]),
                .out_value(bf16)
            );

            lg_fp_fp32_to_fp16 u_fp16 (
                .in_value (read_word[l*LANE_W+:LANE_W]),
                .out_value(fp16)
            );

            assign narrow[l*HALF_W+:HALF_W] = fp16_reg ? fp16 : bf16;
        end
    endgenerate

    // Beat b from vectors b-1 and b: half-word p takes element half-word p - offset/2
    wire [           4:0] shift = offset_reg[5:1];
    wire [`LG_DATA_W-1:0] beat_data;
    wire [`LG_STRB_W-1:0] beat_strb;
    wire [    BYTE_W-1:0] beat_base = {beat_reg, 6'd0};
    wire [    BYTE_W-1:0] row_end = bytes_reg + {7'd0, offset_reg};

    generate
        for (l = 0; l < HALVES; l = l + 1) begin : g_shift
            localparam [4:0] POS = l;
            wire [5:0] source = {1'b0, POS} - {1'b0, shift};
            assign beat_data[l*HALF_W+:HALF_W] = !source[5] ?
                vector_reg[source[4:0]*HALF_W+:HALF_W] : previous_reg[source[4:0]*HALF_W+:HALF_W];
        end
        for (l = 0; l < `LG_STRB_W; l = l + 1) begin : g_strb
            localparam [BYTE_W-1:0] BYTE = l;
            wire [BYTE_W-1:0] address = beat_base + BYTE;
            assign beat_strb[l] = (address >= {7'd0, offset_reg}) && (address < row_end);
        end
    endgenerate

    wire out_free = !out_valid_reg || dw_ready;
    wire start_take = start_valid && start_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= ST_IDLE;
            out_valid_reg <= 1'b0;
            second_reg    <= 1'b0;
            beat_reg      <= 7'd0;
        end else begin
            if (dw_ready) begin
                out_valid_reg <= 1'b0;
            end
            case (state_reg)
                ST_IDLE: begin
                    if (start_take) begin
                        beat_reg   <= 7'd0;
                        second_reg <= 1'b0;
                        state_reg  <= ST_READ;
                    end
                end
                ST_READ: begin
                    if (rd_grant) begin
                        state_reg <= ST_WAIT;
                    end
                end
                ST_WAIT: begin
                    if (wide_reg || second_reg) begin
                        second_reg <= 1'b0;
                        state_reg  <= ST_OUT;
                    end else begin
                        second_reg <= 1'b1;
                        state_reg  <= ST_READ;
                    end
                end
                default: begin
                    if (out_free) begin
                        out_valid_reg <= 1'b1;
                        beat_reg      <= beat_reg + 1'b1;
                        state_reg     <= (beat_reg == beats_reg - 1'b1) ? ST_IDLE : ST_READ;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start_take) begin
            slot_reg     <= start_slot;
            wide_reg     <= start_wide;
            fp16_reg     <= (start_format == `LG_FMT_FP16);
            offset_reg   <= start_offset;
            bytes_reg    <= start_bytes;
            beats_reg    <= start_beats;
            previous_reg <= {`LG_DATA_W{1'b0}};
        end
        if (state_reg == ST_WAIT) begin
            if (wide_reg) begin
                vector_reg <= read_word;
            end else if (second_reg) begin
                vector_reg[`LG_DATA_W-1:256] <= narrow;
            end else begin
                vector_reg[255:0] <= narrow;
            end
        end
        if (state_reg == ST_OUT && out_free) begin
            out_data_reg <= beat_data;
            out_strb_reg <= beat_strb;
            out_last_reg <= (beat_reg == beats_reg - 1'b1);
            previous_reg <= vector_reg;
        end
    end

    assign start_ready = (state_reg == ST_IDLE) && !out_valid_reg;
    assign dw_valid    = out_valid_reg;
    assign dw_data     = out_data_reg;
    assign dw_strb     = out_strb_reg;
    assign dw_last     = out_last_reg;

endmodule
