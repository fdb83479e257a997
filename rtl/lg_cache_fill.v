`include "lg_defines.vh"

// Fill side of the row cache. Beats of entries that missed are picked off the
// two read ports as they land, mapped to their line through a per-entry record
// and queued per port for the data banks. When an entry's last beat has been
// counted, a validate record waits until every write queued before it has
// reached the banks and then reports the line good or failed to lg_cache.
module lg_cache_fill (
    input  wire                       clk,
    input  wire                       rst_n,
    // Fill starts from the tag pipeline
    input  wire                       start_valid,
    input  wire [    `LG_ENTRY_W-1:0] start_entry,
    input  wire [`LG_CACHE_SET_W-1:0] start_set,
    input  wire [`LG_CACHE_WAY_W-1:0] start_way,
    input  wire [                1:0] start_chunk,
    // Landing beats
    input  wire                       l0_valid,
    input  wire [    `LG_ENTRY_W-1:0] l0_entry,
    input  wire [                2:0] l0_addr,
    input  wire [     `LG_DATA_W-1:0] l0_data,
    input  wire [                1:0] l0_resp,
    input  wire                       l1_valid,
    input  wire [    `LG_ENTRY_W-1:0] l1_entry,
    input  wire [                2:0] l1_addr,
    input  wire [     `LG_DATA_W-1:0] l1_data,
    input  wire [                1:0] l1_resp,
    input  wire                       ld_valid,
    input  wire [    `LG_ENTRY_W-1:0] ld_entry,
    input  wire                       ld_error,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_nofill,
    // Cancels of validates in flight
    input  wire                       kill_all,
    input  wire                       kill_set_valid,
    input  wire [`LG_CACHE_SET_W-1:0] kill_set,
    // Bank write queues
    output wire [                1:0] wq_valid,
    input  wire [                1:0] wq_pop,
    output wire [                5:0] wq_bank,
    output wire [               17:0] wq_addr,
    output wire [   2*`LG_DATA_W-1:0] wq_data,
    // Line results
    output wire                       val_valid,
    output wire [`LG_CACHE_SET_W-1:0] val_set,
    output wire [`LG_CACHE_WAY_W-1:0] val_way,
    output wire                       val_ok
);

    localparam N = `LG_NUM_ENTRIES;
    localparam LINES = `LG_CACHE_SETS * `LG_CACHE_WAYS;
    localparam LINE_W = `LG_CACHE_SET_W + `LG_CACHE_WAY_W;
    localparam MAP_W = LINE_W + 2;
    localparam WQ_W = 3 + LINE_W + `LG_DATA_W;
    localparam WQ_DEPTH = 8;
    localparam VQ_DEPTH = 32;
    localparam VQ_W = 5;
    localparam CNT_W = 8;

    genvar p;
    integer                   i;

    // Entries with a fill in progress
    reg     [          N-1:0] active_reg;
    reg     [      LINES-1:0] bad_reg;

    wire    [     LINE_W-1:0] start_line = {start_set, start_way};
    wire    [      MAP_W-1:0] start_map = {start_line, start_chunk};

    // Port beats: map read in the landing cycle, bank write queued a cycle later
    wire    [            1:0] in_valid = {l1_valid, l0_valid};
    wire    [`LG_ENTRY_W-1:0] in_entry                              [0:1];
    wire    [            2:0] in_addr                               [0:1];
    wire    [ `LG_DATA_W-1:0] in_data                               [0:1];
    wire    [            1:0] in_resp                               [0:1];

    assign in_entry[0] = l0_entry;
    assign in_entry[1] = l1_entry;
    assign in_addr[0]  = l0_addr;
    assign in_addr[1]  = l1_addr;
    assign in_data[0]  = l0_data;
    assign in_data[1]  = l1_data;
    assign in_resp[0]  = l0_resp;
    assign in_resp[1]  = l1_resp;

    wire [       1:0] bad_set;
    wire [LINE_W-1:0] bad_line  [0:1];
    wire [       1:0] wq_ready;
    wire [ CNT_W-1:0] push_count[0:1];
    wire [ CNT_W-1:0] pop_count [0:1];

    generate
        for (p = 0; p < 2; p = p + 1) begin : g_port
            reg                   beat_valid_reg;
            reg                   beat_ok_reg;
            reg  [           2:0] beat_addr_reg;
            reg  [`LG_DATA_W-1:0] beat_data_reg;
            reg  [     CNT_W-1:0] push_count_reg;
            reg  [     CNT_W-1:0] pop_count_reg;
            wire [     MAP_W-1:0] map;
            /* verilator lint_off UNUSEDSIGNAL */
            // The push and pop counters stand in for the occupancy
            wire [           3:0] wq_count;
            /* verilator lint_on UNUSEDSIGNAL */

            lg_ram_1r1w #(
                .WIDTH (MAP_W),
                .DEPTH (N),
                .ADDR_W(`LG_ENTRY_W),
                .GROUPS(1)
            ) u_map (
                .clk    (clk),
                .wr_en  (start_valid),
                .wr_mask(1'b1),
                .wr_addr(start_entry),
                .wr_data(start_map),
                .rd_en  (in_valid[p]),
                .rd_addr(in_entry[p]),
                .rd_data(map)
            );

            always @(posedge clk) begin
                if (!rst_n) begin
                    beat_valid_reg <= 1'b0;
                    beat_ok_reg    <= 1'b0;
                end else begin
                    beat_valid_reg <= in_valid[p] && active_reg[in_entry[p]];
                    beat_ok_reg    <= (in_resp[p] == `LG_AXI_RESP_OKAY)
                                      || (in_resp[p] == `LG_AXI_RESP_EXOKAY);
                end
            end

            always @(posedge clk) begin
                if (in_valid[p]) begin
                    beat_addr_reg <= in_addr[p];
                    beat_data_reg <= in_data[p];
                end
            end

            // Beat k of the entry is beat k of the line, placed in bank k ^ set
            wire [LINE_W-1:0] line = map[MAP_W-1:2];
            wire [       2:0] beat = beat_addr_reg - {map[1:0], 1'b0};
            wire [       2:0] bank = beat ^ line[`LG_CACHE_WAY_W+:3];
            wire              push = beat_valid_reg && beat_ok_reg && wq_ready[p];

            // A beat with an error or with no room fails its line
            assign bad_set[p]  = beat_valid_reg && !push;
            assign bad_line[p] = line;

            lg_fifo #(
                .WIDTH (WQ_W),
                .DEPTH (WQ_DEPTH),
                .ADDR_W(3)
            ) u_wq (
                .clk(clk),
                .rst_n(rst_n),
                .s_valid(push),
                .s_ready(wq_ready[p]),
                .s_data({bank, line, beat_data_reg}),
                .m_valid(wq_valid[p]),
                .m_ready(wq_pop[p]),
                .m_data({
                    wq_bank[p*3+:3], wq_addr[p*LINE_W+:LINE_W], wq_data[p*`LG_DATA_W+:`LG_DATA_W]
                }),
                .count(wq_count)
            );

            always @(posedge clk) begin
                if (!rst_n) begin
                    push_count_reg <= {CNT_W{1'b0}};
                    pop_count_reg  <= {CNT_W{1'b0}};
                end else begin
                    if (push) begin
                        push_count_reg <= push_count_reg + 1'b1;
                    end
                    if (wq_valid[p] && wq_pop[p]) begin
                        pop_count_reg <= pop_count_reg + 1'b1;
                    end
                end
            end

            assign push_count[p] = push_count_reg;
            assign pop_count[p]  = pop_count_reg;
        end
    endgenerate

    // Entry and line flags
    wire ld_active = ld_valid && active_reg[ld_entry];

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= {N{1'b0}};
        end else begin
            if (ld_active) begin
                active_reg[ld_entry] <= 1'b0;
            end
            if (start_valid) begin
                active_reg[start_entry] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            bad_reg <= {LINES{1'b0}};
        end else begin
            if (bad_set[0]) begin
                bad_reg[bad_line[0]] <= 1'b1;
            end
            if (bad_set[1]) begin
                bad_reg[bad_line[1]] <= 1'b1;
            end
            if (start_valid) begin
                bad_reg[start_line] <= 1'b0;
            end
        end
    end

    // Entry's last beat counted: look up its line
    wire [LINE_W-1:0] ld_line;
    reg               ld_valid_reg;
    reg               ld_ok_reg;

    lg_ram_1r1w #(
        .WIDTH (LINE_W),
        .DEPTH (N),
        .ADDR_W(`LG_ENTRY_W),
        .GROUPS(1)
    ) u_ld_map (
        .clk    (clk),
        .wr_en  (start_valid),
        .wr_mask(1'b1),
        .wr_addr(start_entry),
        .wr_data(start_line),
        .rd_en  (ld_active),
        .rd_addr(ld_entry),
        .rd_data(ld_line)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            ld_valid_reg <= 1'b0;
            ld_ok_reg    <= 1'b0;
        end else begin
            ld_valid_reg <= ld_active;
            ld_ok_reg    <= !ld_error && !entry_orphan[ld_entry] && !entry_nofill[ld_entry];
        end
    end


    // Validate queue. Each record waits for the bank writes queued before it,
    // counted by the push and pop counters of both ports.
    reg  [  LINE_W-1:0] vq_line_reg                                           [0:VQ_DEPTH-1];
    reg  [   CNT_W-1:0] vq_snap0_reg                                          [0:VQ_DEPTH-1];
    reg  [   CNT_W-1:0] vq_snap1_reg                                          [0:VQ_DEPTH-1];
    reg  [VQ_DEPTH-1:0] vq_ok_reg;
    reg  [    VQ_W-1:0] vq_head_reg;
    reg  [    VQ_W-1:0] vq_tail_reg;
    reg  [      VQ_W:0] vq_count_reg;

    wire                vq_push = ld_valid_reg;
    wire                vq_any = (vq_count_reg != {(VQ_W + 1) {1'b0}});
    wire [   CNT_W-1:0] wait0 = pop_count[0] - vq_snap0_reg[vq_head_reg];
    wire [   CNT_W-1:0] wait1 = pop_count[1] - vq_snap1_reg[vq_head_reg];
    wire                vq_pop = vq_any && !wait0[CNT_W-1] && !wait1[CNT_W-1];

    always @(posedge clk) begin
        if (vq_push) begin
            vq_line_reg[vq_tail_reg]  <= ld_line;
            vq_snap0_reg[vq_tail_reg] <= push_count[0];
            vq_snap1_reg[vq_tail_reg] <= push_count[1];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            vq_ok_reg    <= {VQ_DEPTH{1'b0}};
            vq_head_reg  <= {VQ_W{1'b0}};
            vq_tail_reg  <= {VQ_W{1'b0}};
            vq_count_reg <= {(VQ_W + 1) {1'b0}};
        end else begin
            for (i = 0; i < VQ_DEPTH; i = i + 1) begin
                if (kill_all || (kill_set_valid && (vq_line_reg[i][LINE_W-1:`LG_CACHE_WAY_W] == kill_set))) begin
                    vq_ok_reg[i] <= 1'b0;
                end
            end
            if (vq_push) begin
                vq_ok_reg[vq_tail_reg] <= ld_ok_reg && !kill_all
                                          && !(kill_set_valid && (ld_line[LINE_W-1:`LG_CACHE_WAY_W] == kill_set));
                vq_tail_reg <= vq_tail_reg + 1'b1;
            end
            if (vq_pop) begin
                vq_head_reg <= vq_head_reg + 1'b1;
            end
            case ({
                vq_push, vq_pop
            })
                2'b10:   vq_count_reg <= vq_count_reg + 1'b1;
                2'b01:   vq_count_reg <= vq_count_reg - 1'b1;
                default: vq_count_reg <= vq_count_reg;
            endcase
        end
    end

    wire [LINE_W-1:0] head_line = vq_line_reg[vq_head_reg];

    assign val_valid = vq_pop;
    assign val_set   = head_line[LINE_W-1:`LG_CACHE_WAY_W];
    assign val_way   = head_line[`LG_CACHE_WAY_W-1:0];
    assign val_ok    = vq_ok_reg[vq_head_reg] && !bad_reg[head_line];

endmodule
