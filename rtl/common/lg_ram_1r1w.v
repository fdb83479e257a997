// One-read one-write RAM wrapper with one-cycle read latency and a write
// enable per group of WIDTH/GROUPS bits. Arrays over 4,096 bits map to
// fakeregfile_128x64 tiles when LG_USE_MACROS is defined, others are flops.
// A read of the address written in the same cycle returns the old data.
module lg_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter GROUPS = 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [GROUPS-1:0] wr_mask,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

    localparam GROUP_W = WIDTH / GROUPS;

`ifdef LG_USE_MACROS
    localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
    localparam USE_MACRO = 0;
`endif

    genvar g;

    generate
        if (USE_MACRO) begin : g_macro
            localparam TILE_W = 64;
            localparam TILE_D = 128;
            localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
            localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
            localparam PAD_W = COLS * TILE_W;
            localparam BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
            localparam FULL_W = (ADDR_W > 7) ? ADDR_W : 8;

            // Widened addresses keep the bank selects in range at 128 words
            wire [FULL_W-1:0] wr_full = {{(FULL_W - ADDR_W) {1'b0}}, wr_addr};
            wire [FULL_W-1:0] rd_full = {{(FULL_W - ADDR_W) {1'b0}}, rd_addr};

            wire [ PAD_W-1:0] bit_mask;
            wire [ PAD_W-1:0] wr_data_pad;
            wire [ PAD_W-1:0] rd_tile                                         [0:ROWS-1];
            reg  [BANK_W-1:0] rd_bank_reg;

            for (g = 0; g < PAD_W; g = g + 1) begin : g_mask
                if (g < WIDTH) begin : g_live
                    assign bit_mask[g]    = wr_mask[g/GROUP_W];
                    assign wr_data_pad[g] = wr_data[g];
                end else begin : g_pad
                    assign bit_mask[g]    = 1'b0;
                    assign wr_data_pad[g] = 1'b0;
                end
            end

            // Bank select for the read mux
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_bank_reg <= (ROWS > 1) ? rd_full[FULL_W-1:7] : {BANK_W{1'b0}};
                end
            end

            genvar r;
            genvar c;
            genvar k;
            for (r = 0; r < ROWS; r = r + 1) begin : g_row
                wire row_wr = wr_en && ((ROWS == 1) || (wr_full[FULL_W-1:7] == r));
                wire row_rd = rd_en && ((ROWS == 1) || (rd_full[FULL_W-1:7] == r));
                for (c = 0; c < COLS; c = c + 1) begin : g_col
                    localparam FIRST_G = (c * TILE_W) / GROUP_W;
                    localparam LAST_BIT = ((c + 1) * TILE_W < WIDTH) ? (c + 1) * TILE_W - 1 : WIDTH - 1;
                    localparam LAST_G = LAST_BIT / GROUP_W;

                    // A tile inside one mask group takes the group on its write
                    // enable and a constant bit mask. This keeps the mask off
                    // the wide fan-out to every bit of the tile.
                    wire              col_wr;
                    wire [TILE_W-1:0] col_mask;
                    if (FIRST_G == LAST_G) begin : g_group
                        assign col_wr = row_wr && wr_mask[FIRST_G];
                        for (k = 0; k < TILE_W; k = k + 1) begin : g_const
                            assign col_mask[k] = (c * TILE_W + k < WIDTH);
                        end
                    end else begin : g_bits
                        assign col_wr   = row_wr;
                        assign col_mask = bit_mask[c*TILE_W+:TILE_W];
                    end

                    fakeregfile_128x64 u_tile (
                        .rclk     (clk),
                        .wclk     (clk),
                        .ren_in   (row_rd),
                        .raddr_in (rd_full[6:0]),
                        .rdata_out(rd_tile[r][c*TILE_W+:TILE_W]),
                        .wen_in   (col_wr),
                        .waddr_in (wr_full[6:0]),
                        .wdata_in (wr_data_pad[c*TILE_W+:TILE_W]),
                        .wmask_in (col_mask)
                    );
                end
            end

            assign rd_data = rd_tile[rd_bank_reg][WIDTH-1:0];
        end else begin : g_flops
            reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            for (g = 0; g < GROUPS; g = g + 1) begin : g_write
                always @(posedge clk) begin
                    if (wr_en && wr_mask[g]) begin
                        mem_reg[wr_addr][g*GROUP_W+:GROUP_W] <= wr_data[g*GROUP_W+:GROUP_W];
                    end
                end
            end

            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem_reg[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
