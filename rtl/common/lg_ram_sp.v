// Single-port RAM wrapper with one-cycle read latency. Arrays over 4,096 bits
// map to fakeram7_256x256 tiles when LG_USE_MACROS is defined, others are flops.
// The macro has no write mask, so neither has the wrapper.
module lg_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef LG_USE_MACROS
    localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
    localparam USE_MACRO = 0;
`endif

    generate
        if (USE_MACRO) begin : g_macro
            localparam TILE_W = 256;
            localparam TILE_D = 256;
            localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
            localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
            localparam PAD_W = COLS * TILE_W;
            localparam BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
            localparam FULL_W = (ADDR_W > 8) ? ADDR_W : 9;

            // A widened address keeps the bank select in range at 256 words
            wire [FULL_W-1:0] full_addr = {{(FULL_W - ADDR_W) {1'b0}}, addr};

            wire [ PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
            wire [ PAD_W-1:0] rd_tile                                           [0:ROWS-1];
            reg  [BANK_W-1:0] bank_reg;
            wire [       7:0] tile_addr;

            if (ADDR_W >= 8) begin : g_wide_addr
                assign tile_addr = addr[7:0];
            end else begin : g_narrow_addr
                assign tile_addr = {{(8 - ADDR_W) {1'b0}}, addr};
            end

            always @(posedge clk) begin
                if (en && !wr_en) begin
                    bank_reg <= (ROWS > 1) ? full_addr[FULL_W-1:8] : {BANK_W{1'b0}};
                end
            end

            genvar r;
            genvar c;
            for (r = 0; r < ROWS; r = r + 1) begin : g_row
                wire row_en = en && ((ROWS == 1) || (full_addr[FULL_W-1:8] == r));
                for (c = 0; c < COLS; c = c + 1) begin : g_col
                    fakeram7_256x256 u_tile (
                        .clk    (clk),
                        .ce_in  (row_en),
                        .we_in  (wr_en),
                        .addr_in(tile_addr),
                        .wd_in  (wr_data_pad[c*TILE_W+:TILE_W]),
                        .rd_out (rd_tile[r][c*TILE_W+:TILE_W])
                    );
                end
            end

            assign rd_data = rd_tile[bank_reg][WIDTH-1:0];
        end else begin : g_flops
            reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge clk) begin
                if (en && wr_en) begin
                    mem_reg[addr] <= wr_data;
                end
                if (en && !wr_en) begin
                    rd_data_reg <= mem_reg[addr];
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
