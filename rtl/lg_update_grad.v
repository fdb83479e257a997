`include "lg_defines.vh"

// Gradient buffer of the update unit: one 4 KB region per update slot, held as
// aligned words of 16 FP32 lanes (word w holds elements 16w to 16w+15). The
// words sit in four banks by w mod 4, so a gradient beat, which is rotated by
// its row's offset and lands in two neighbouring words, writes two banks in
// one cycle. Gradient beats always win the write port and hold off the row
// results of the same bank. Reads go to the row arithmetic first, then to the
// write-out and last to the sum of squares. Row results have a write port
// per bank, because results of different banks may wait for a free cycle.
module lg_update_grad (
    input  wire                       clk,
    input  wire                       rst_n,
    // Gradient beats
    input  wire                       beat_valid,
    input  wire [    `LG_USLOT_W-1:0] beat_slot,
    input  wire [    `LG_BEATS_W-1:0] beat_index,
    input  wire [                3:0] beat_shift,
    input  wire [     `LG_DATA_W-1:0] beat_data,
    // Row results, one write per bank
    input  wire [                3:0] result_valid,
    input  wire [            4*7-1:0] result_addr,
    input  wire [4*`LG_UPD_LANES-1:0] result_mask,
    input  wire [   4*`LG_DATA_W-1:0] result_data,
    output wire [                3:0] result_ready,
    // Reads, one word each
    input  wire                       alu_rd_valid,
    input  wire [                1:0] alu_rd_bank,
    input  wire [                6:0] alu_rd_addr,
    input  wire                       pack_rd_valid,
    input  wire [                1:0] pack_rd_bank,
    input  wire [                6:0] pack_rd_addr,
    output wire                       pack_rd_grant,
    input  wire                       step_rd_valid,
    input  wire [                1:0] step_rd_bank,
    input  wire [                6:0] step_rd_addr,
    output wire                       step_rd_grant,
    output wire [   4*`LG_DATA_W-1:0] rd_data
);

    localparam LANE_W = 32;
    localparam NUM_BANKS = 4;
    localparam LAST_WORD = 63;

    genvar b;

    // Beat rotation: lane l takes beat lane (l + shift) mod 16
    wire [`LG_DATA_W-1:0] rotated;

    generate
        for (b = 0; b < `LG_UPD_LANES; b = b + 1) begin : g_rotate
            localparam [3:0] LANE = b;
            wire [3:0] source = LANE + beat_shift;
            assign rotated[b*LANE_W+:LANE_W] = beat_data[source*LANE_W+:LANE_W];
        end
    endgenerate

    // Registered beat
    reg                   beat_valid_reg;
    reg [`LG_USLOT_W-1:0] beat_slot_reg;
    reg [`LG_BEATS_W-1:0] beat_index_reg;
    reg [            3:0] beat_shift_reg;
    reg [ `LG_DATA_W-1:0] beat_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            beat_valid_reg <= 1'b0;
        end else begin
            beat_valid_reg <= beat_valid;
        end
        if (beat_valid) begin
            beat_slot_reg  <= beat_slot;
            beat_index_reg <= beat_index;
            beat_shift_reg <= beat_shift;
            beat_data_reg  <= rotated;
        end
    end

    // The beat's lanes below 16 - shift belong to word beat, the rest to word beat - 1
    wire [`LG_BEATS_W-1:0] low_word = beat_index_reg;
    wire [5:0] high_word = beat_index_reg[5:0] - 1'b1;
    wire low_live = beat_valid_reg && (low_word <= LAST_WORD);
    wire                   high_live = beat_valid_reg && (beat_shift_reg != 4'd0) &&
        (beat_index_reg != {`LG_BEATS_W{1'b0}});

    wire [`LG_UPD_LANES-1:0] low_mask;

    generate
        for (b = 0; b < `LG_UPD_LANES; b = b + 1) begin : g_low_mask
            localparam [4:0] LANE = b;
            assign low_mask[b] = (LANE + {1'b0, beat_shift_reg}) < 5'd16;
        end
    endgenerate

    wire [NUM_BANKS-1:0] beat_bank_busy;
    assign result_ready = ~beat_bank_busy;

    // Read grants: arithmetic, then write-out, then sum of squares
    assign pack_rd_grant = !(alu_rd_valid && (alu_rd_bank == pack_rd_bank));
    assign step_rd_grant = !(alu_rd_valid && (alu_rd_bank == step_rd_bank)) &&
        !(pack_rd_valid && pack_rd_grant && (pack_rd_bank == step_rd_bank));

    generate
        for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
            wire                     low_hit = low_live && (low_word[1:0] == b);
            wire                     high_hit = high_live && (high_word[1:0] == b);
            wire                     res_hit = result_valid[b] && !low_hit && !high_hit;
            reg  [              6:0] wr_addr;
            reg  [`LG_UPD_LANES-1:0] wr_mask;

            always @(*) begin
                if (low_hit) begin
                    wr_addr = {beat_slot_reg, low_word[5:2]};
                    wr_mask = low_mask;
                end else if (high_hit) begin
                    wr_addr = {beat_slot_reg, high_word[5:2]};
                    wr_mask = ~low_mask;
                end else begin
                    wr_addr = result_addr[b*7+:7];
                    wr_mask = result_mask[b*`LG_UPD_LANES+:`LG_UPD_LANES];
                end
            end

            assign beat_bank_busy[b] = low_hit || high_hit;

            wire       alu_hit = alu_rd_valid && (alu_rd_bank == b);
            wire       pack_hit = pack_rd_valid && pack_rd_grant && (pack_rd_bank == b);
            wire       step_hit = step_rd_valid && step_rd_grant && (step_rd_bank == b);
            wire [6:0] rd_addr = alu_hit ? alu_rd_addr : (pack_hit ? pack_rd_addr : step_rd_addr);

            lg_ram_1r1w #(
                .WIDTH (`LG_DATA_W),
                .DEPTH (`LG_NUM_USLOTS * 16),
                .ADDR_W(7),
                .GROUPS(`LG_UPD_LANES)
            ) u_ram (
                .clk(clk),
                .wr_en(low_hit || high_hit || res_hit),
                .wr_mask(wr_mask),
                .wr_addr(wr_addr),
                .wr_data(beat_bank_busy[b] ? beat_data_reg : result_data[b*`LG_DATA_W+:`LG_DATA_W]),
                .rd_en(alu_hit || pack_hit || step_hit),
                .rd_addr(rd_addr),
                .rd_data(rd_data[b*`LG_DATA_W+:`LG_DATA_W])
            );
        end
    endgenerate

endmodule
