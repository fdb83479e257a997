`include "lg_defines.vh"

// Data banks of the row cache and the hit copy engine. Beat k of the line in
// (set, way) sits in bank k ^ set[2:0] at word {set, way}, so two consecutive
// beats are always in two different banks and the copy engine reads a pair
// per cycle. Fill writes from the two port queues go first. A copy reads only
// its first beat when the bank of the second is being written, and waits a
// cycle when the bank of the first is. A way stays busy for victim choice
// until the last read of every copy queued on it has issued.
module lg_cache_data (
    input  wire                       clk,
    input  wire                       rst_n,
    // Hit copies from the tag pipeline
    input  wire                       cp_valid,
    input  wire [    `LG_ENTRY_W-1:0] cp_entry,
    input  wire [    `LG_CHUNK_W-1:0] cp_chunk,
    input  wire [    `LG_BEATS_W-1:0] cp_beats,
    input  wire [`LG_CACHE_SET_W-1:0] cp_set,
    input  wire [`LG_CACHE_WAY_W-1:0] cp_way,
    output wire [                3:0] cp_count,
    // Ways of one set with copies queued
    input  wire [`LG_CACHE_SET_W-1:0] busy_set,
    output wire [ `LG_CACHE_WAYS-1:0] busy_ways,
    // Fill writes
    input  wire [                1:0] wq_valid,
    output wire [                1:0] wq_pop,
    input  wire [                5:0] wq_bank,
    input  wire [               17:0] wq_addr,
    input  wire [   2*`LG_DATA_W-1:0] wq_data,
    // Copy beats to lg_assemble
    output wire                       lc_valid,
    input  wire                       lc_ready,
    output wire [    `LG_ENTRY_W-1:0] lc_entry,
    output wire [`LG_LAND_ADDR_W-1:0] lc_addr,
    output wire                       lc_pair,
    output wire [   2*`LG_DATA_W-1:0] lc_data,
    output wire [                1:0] lc_resp,
    output wire [    `LG_BEATS_W-1:0] lc_beats
);

    localparam BANKS = 8;
    localparam LINE_W = `LG_CACHE_SET_W + `LG_CACHE_WAY_W;
    localparam CQ_DEPTH = 8;
    localparam CQ_W = 3;
    localparam LC_DEPTH = 4;
    localparam LC_W = `LG_ENTRY_W + `LG_LAND_ADDR_W + `LG_BEATS_W + 1 + 2 * `LG_DATA_W;

    integer i;
    genvar b;

    // Copy queue in flops, so every record can be compared for victim choice
    reg  [`LG_ENTRY_W-1:0] cq_entry_reg [0:CQ_DEPTH-1];
    reg  [`LG_CHUNK_W-1:0] cq_chunk_reg [0:CQ_DEPTH-1];
    reg  [`LG_BEATS_W-1:0] cq_beats_reg [0:CQ_DEPTH-1];
    reg  [     LINE_W-1:0] cq_line_reg  [0:CQ_DEPTH-1];
    reg  [   CQ_DEPTH-1:0] cq_used_reg;
    reg  [       CQ_W-1:0] cq_head_reg;
    reg  [       CQ_W-1:0] cq_tail_reg;
    reg  [         CQ_W:0] cq_count_reg;
    reg  [            2:0] beat_reg;

    wire                   cq_pop;

    always @(posedge clk) begin
        if (cp_valid) begin
            cq_entry_reg[cq_tail_reg] <= cp_entry;
            cq_chunk_reg[cq_tail_reg] <= cp_chunk;
            cq_beats_reg[cq_tail_reg] <= cp_beats;
            cq_line_reg[cq_tail_reg]  <= {cp_set, cp_way};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            cq_used_reg  <= {CQ_DEPTH{1'b0}};
            cq_head_reg  <= {CQ_W{1'b0}};
            cq_tail_reg  <= {CQ_W{1'b0}};
            cq_count_reg <= {(CQ_W + 1) {1'b0}};
        end else begin
            if (cp_valid) begin
                cq_used_reg[cq_tail_reg] <= 1'b1;
                cq_tail_reg              <= cq_tail_reg + 1'b1;
            end
            if (cq_pop) begin
                cq_used_reg[cq_head_reg] <= 1'b0;
                cq_head_reg              <= cq_head_reg + 1'b1;
            end
            case ({
                cp_valid, cq_pop
            })
                2'b10:   cq_count_reg <= cq_count_reg + 1'b1;
                2'b01:   cq_count_reg <= cq_count_reg - 1'b1;
                default: cq_count_reg <= cq_count_reg;
            endcase
        end
    end

    assign cp_count = cq_count_reg;

    // Busy ways of the queried set
    reg [`LG_CACHE_WAYS-1:0] busy;
    always @(*) begin
        busy = {`LG_CACHE_WAYS{1'b0}};
        for (i = 0; i < CQ_DEPTH; i = i + 1) begin
            if (cq_used_reg[i] && (cq_line_reg[i][LINE_W-1:`LG_CACHE_WAY_W] == busy_set)) begin
                busy[cq_line_reg[i][`LG_CACHE_WAY_W-1:0]] = 1'b1;
            end
        end
    end
    assign busy_ways = busy;

    // Copy read of the head record, one or two beats
    wire [LINE_W-1:0] head_line = cq_line_reg[cq_head_reg];
    wire [`LG_BEATS_W-1:0] head_beats = cq_beats_reg[cq_head_reg];
    wire [2:0] set_low = head_line[`LG_CACHE_WAY_W+:3];
    wire [2:0] second_beat = beat_reg + 1'b1;
    wire [2:0] rd_bank = beat_reg ^ set_low;
    wire [2:0] rd_bank_second = second_beat ^ set_low;
    wire [2:0] lc_count;
    reg rd_valid_reg;
    wire lc_room = ({1'b0, lc_count} + {3'b000, rd_valid_reg}) < LC_DEPTH[3:0];
    wire rd_want = cq_used_reg[cq_head_reg] && lc_room;

    // Port writes first, the two ports taking turns on one bank
    reg turn_reg;
    wire [2:0] bank0 = wq_bank[2:0];
    wire [2:0] bank1 = wq_bank[5:3];
    wire clash = wq_valid[0] && wq_valid[1] && (bank0 == bank1);
    wire wr0 = wq_valid[0] && (!clash || !turn_reg);
    wire wr1 = wq_valid[1] && (!clash || turn_reg);
    wire first_free = !(wr0 && (bank0 == rd_bank)) && !(wr1 && (bank1 == rd_bank));
    wire second_free = !(wr0 && (bank0 == rd_bank_second)) && !(wr1 && (bank1 == rd_bank_second));
    wire second_left = ({4'b0000, beat_reg} + 7'd2 <= head_beats);
    wire rd_go = rd_want && first_free;
    wire rd_pair = rd_go && second_left && second_free;
    wire [`LG_BEATS_W-1:0] beats_read = {4'b0000, beat_reg} + (rd_pair ? 7'd2 : 7'd1);
    wire last_read = (beats_read == head_beats);

    assign wq_pop = {wr1, wr0};
    assign cq_pop = rd_go && last_read;

    always @(posedge clk) begin
        if (!rst_n) begin
            turn_reg <= 1'b0;
        end else if (clash) begin
            turn_reg <= !turn_reg;
        end
    end

    reg [                2:0] rd_bank_reg;
    reg [                2:0] rd_bank_second_reg;
    reg                       rd_pair_reg;
    reg [    `LG_ENTRY_W-1:0] rd_entry_reg;
    reg [`LG_LAND_ADDR_W-1:0] rd_addr_reg;
    reg [    `LG_BEATS_W-1:0] rd_beats_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_valid_reg <= 1'b0;
            beat_reg     <= 3'd0;
        end else begin
            rd_valid_reg <= rd_go;
            if (rd_go) begin
                beat_reg <= last_read ? 3'd0 : beats_read[2:0];
            end
        end
    end

    always @(posedge clk) begin
        if (rd_go) begin
            rd_bank_reg        <= rd_bank;
            rd_bank_second_reg <= rd_bank_second;
            rd_pair_reg        <= rd_pair;
            rd_entry_reg       <= cq_entry_reg[cq_head_reg];
            rd_addr_reg        <= {cq_chunk_reg[cq_head_reg], 1'b0} + {7'd0, beat_reg};
            rd_beats_reg       <= head_beats;
        end
    end

    // Banks
    wire [`LG_DATA_W-1:0] bank_rd[0:BANKS-1];

    generate
        for (b = 0; b < BANKS; b = b + 1) begin : g_bank
            wire sel0 = wr0 && (bank0 == b);
            wire sel1 = wr1 && (bank1 == b);
            wire selr = (rd_go && (rd_bank == b)) || (rd_pair && (rd_bank_second == b));
            wire [LINE_W-1:0] addr = sel0 ? wq_addr[LINE_W-1:0] : (sel1 ? wq_addr[2*LINE_W-1:LINE_W] : head_line);
            wire [`LG_DATA_W-1:0] data = sel0 ? wq_data[`LG_DATA_W-1:0] : wq_data[2*`LG_DATA_W-1:`LG_DATA_W];

            lg_ram_sp #(
                .WIDTH (`LG_DATA_W),
                .DEPTH (`LG_CACHE_SETS * `LG_CACHE_WAYS),
                .ADDR_W(LINE_W)
            ) u_bank (
                .clk    (clk),
                .en     (sel0 || sel1 || selr),
                .wr_en  (sel0 || sel1),
                .addr   (addr),
                .wr_data(data),
                .rd_data(bank_rd[b])
            );
        end
    endgenerate

    // Copy beats out, the second beat in the upper half. The read credit
    // keeps the FIFO from filling.
    wire [LC_W-1:0] lc_out;
    wire            lc_fifo_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    wire            lc_fifo_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    lg_fifo #(
        .WIDTH (LC_W),
        .DEPTH (LC_DEPTH),
        .ADDR_W(2)
    ) u_lc_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(rd_valid_reg),
        .s_ready(lc_fifo_ready),
        .s_data({
            rd_entry_reg,
            rd_addr_reg,
            rd_beats_reg,
            rd_pair_reg,
            bank_rd[rd_bank_second_reg],
            bank_rd[rd_bank_reg]
        }),
        .m_valid(lc_fifo_valid),
        .m_ready(lc_ready),
        .m_data(lc_out),
        .count(lc_count)
    );

    assign lc_valid                                        = rst_n && lc_fifo_valid;
    assign {lc_entry, lc_addr, lc_beats, lc_pair, lc_data} = lc_out;
    assign lc_resp                                         = `LG_AXI_RESP_OKAY;

endmodule
