`include "lg_defines.vh"

// Landing buffer of 1,024 beats in eight banks by the low address bits, each
// with one write and one read port. The read ports queue their beats in short
// FIFOs and take a bank each cycle, the cache pair of consecutive beats takes
// two neighbouring banks that neither port uses, and every beat is counted
// against its entry, as are the beats of orphan bursts that lg_fetch dropped
// before issue. A complete entry
// waits in a pending set until its group of 64 entries moves it into a
// staging register, and the landed events are taken from the eight staging
// registers in turn.
module lg_assemble_land (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire                       l0_valid,
    input  wire [    `LG_ENTRY_W-1:0] l0_entry,
    input  wire [`LG_LAND_ADDR_W-1:0] l0_addr,
    input  wire [     `LG_DATA_W-1:0] l0_data,
    input  wire [                1:0] l0_resp,
    input  wire [    `LG_BEATS_W-1:0] l0_beats,
    output wire                       l0_hold,
    input  wire                       l1_valid,
    input  wire [    `LG_ENTRY_W-1:0] l1_entry,
    input  wire [`LG_LAND_ADDR_W-1:0] l1_addr,
    input  wire [     `LG_DATA_W-1:0] l1_data,
    input  wire [                1:0] l1_resp,
    input  wire [    `LG_BEATS_W-1:0] l1_beats,
    output wire                       l1_hold,
    input  wire                       lc_valid,
    output wire                       lc_ready,
    input  wire [    `LG_ENTRY_W-1:0] lc_entry,
    input  wire [`LG_LAND_ADDR_W-1:0] lc_addr,
    input  wire                       lc_pair,
    input  wire [   2*`LG_DATA_W-1:0] lc_data,
    input  wire [                1:0] lc_resp,
    input  wire [    `LG_BEATS_W-1:0] lc_beats,
    input  wire                       drop_valid,
    input  wire [    `LG_ENTRY_W-1:0] drop_entry,
    input  wire [    `LG_BEATS_W-1:0] drop_beats,
    input  wire [    `LG_BEATS_W-1:0] drop_total,
    output wire                       ld_valid,
    output wire [    `LG_ENTRY_W-1:0] ld_entry,
    output wire                       ld_error,
    output wire [                1:0] ld_resp,
    input  wire                       ld_ready,
    input  wire [                7:0] bank_rd_en,
    input  wire [            8*7-1:0] bank_rd_row,
    output wire [   8*`LG_DATA_W-1:0] bank_rd_data
);

    localparam NUM_BANKS = 8;
    localparam BANK_ROW_W = `LG_LAND_ADDR_W - 3;
    localparam TAG_W = `LG_ENTRY_W + `LG_LAND_ADDR_W + 2 + `LG_BEATS_W;
    localparam FIFO_DEPTH = 8;
    localparam FIFO_ADDR_W = 3;
    localparam NUM_GROUPS = 8;
    localparam GROUP_SIZE = `LG_NUM_ENTRIES / NUM_GROUPS;
    localparam GROUP_W = 3;
    localparam MEMBER_W = `LG_ENTRY_W - GROUP_W;

    // A port keeps sending for up to three cycles after its hold rises
    // (accept, R stage and landing register), so hold at half full.
    localparam HOLD_LEVEL = 4;

    integer                  i;

    // Port FIFOs
    //
    // The data and the tag of a beat sit in two FIFOs that move together,
    // because one FIFO of both would be an array over the 4,096 bits that
    // synthesis keeps in flops.
    wire                     port_valid   [0:1];
    wire                     port_take    [0:1];
    wire    [`LG_DATA_W-1:0] port_data    [0:1];
    wire    [     TAG_W-1:0] port_tag     [0:1];
    wire    [ FIFO_ADDR_W:0] port_count   [0:1];
    wire    [ FIFO_ADDR_W:0] tag_count    [0:1];
    wire                     port_in_ready[0:1];
    wire                     tag_in_ready [0:1];
    wire                     tag_valid    [0:1];

    lg_fifo #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (FIFO_DEPTH),
        .ADDR_W(FIFO_ADDR_W)
    ) u_fifo0 (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(l0_valid),
        .s_ready(port_in_ready[0]),
        .s_data (l0_data),
        .m_valid(port_valid[0]),
        .m_ready(port_take[0]),
        .m_data (port_data[0]),
        .count  (port_count[0])
    );

    lg_fifo #(
        .WIDTH (TAG_W),
        .DEPTH (FIFO_DEPTH),
        .ADDR_W(FIFO_ADDR_W)
    ) u_tag0 (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(l0_valid),
        .s_ready(tag_in_ready[0]),
        .s_data ({l0_entry, l0_addr, l0_resp, l0_beats}),
        .m_valid(tag_valid[0]),
        .m_ready(port_take[0]),
        .m_data (port_tag[0]),
        .count  (tag_count[0])
    );

    lg_fifo #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (FIFO_DEPTH),
        .ADDR_W(FIFO_ADDR_W)
    ) u_fifo1 (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(l1_valid),
        .s_ready(port_in_ready[1]),
        .s_data (l1_data),
        .m_valid(port_valid[1]),
        .m_ready(port_take[1]),
        .m_data (port_data[1]),
        .count  (port_count[1])
    );

    lg_fifo #(
        .WIDTH (TAG_W),
        .DEPTH (FIFO_DEPTH),
        .ADDR_W(FIFO_ADDR_W)
    ) u_tag1 (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(l1_valid),
        .s_ready(tag_in_ready[1]),
        .s_data ({l1_entry, l1_addr, l1_resp, l1_beats}),
        .m_valid(tag_valid[1]),
        .m_ready(port_take[1]),
        .m_data (port_tag[1]),
        .count  (tag_count[1])
    );

    assign l0_hold = (port_count[0] >= HOLD_LEVEL[FIFO_ADDR_W:0]);
    assign l1_hold = (port_count[1] >= HOLD_LEVEL[FIFO_ADDR_W:0]);

    // Beat fields
    wire [    `LG_ENTRY_W-1:0] src_entry [0:2];
    wire [`LG_LAND_ADDR_W-1:0] src_addr  [0:2];
    wire [     `LG_DATA_W-1:0] src_data  [0:2];
    wire [                1:0] src_resp  [0:2];
    wire [    `LG_BEATS_W-1:0] src_beats [0:2];
    wire                       src_valid [0:2];
    wire                       src_orphan[0:2];
    wire [                2:0] src_bank  [0:2];
    wire                       src_take  [0:2];

    genvar p;
    generate
        for (p = 0; p < 2; p = p + 1) begin : g_port_fields
            assign src_entry[p] = port_tag[p][TAG_W-1-:`LG_ENTRY_W];
            assign src_addr[p]  = port_tag[p][TAG_W-1-`LG_ENTRY_W-:`LG_LAND_ADDR_W];
            assign src_data[p]  = port_data[p];
            assign src_resp[p]  = port_tag[p][2+`LG_BEATS_W-1-:2];
            assign src_beats[p] = port_tag[p][`LG_BEATS_W-1:0];
            assign src_valid[p] = port_valid[p];
        end
    endgenerate

    assign src_entry[2] = lc_entry;
    assign src_addr[2]  = lc_addr;
    assign src_data[2]  = lc_data[`LG_DATA_W-1:0];
    assign src_resp[2]  = lc_resp;
    assign src_beats[2] = lc_beats;
    assign src_valid[2] = lc_valid;

    generate
        for (p = 0; p < 3; p = p + 1) begin : g_src
            assign src_orphan[p] = entry_orphan[src_entry[p]];
            assign src_bank[p]   = src_addr[p][2:0];
        end
    endgenerate

    // Bank grant
    //
    // Orphan beats are counted and never written, so they need no bank. Two
    // port beats for one bank take turns. The second cache beat goes to the
    // next address, which is always the next bank, so a cache pair needs two
    // banks. It takes turns with the port beats that want either of them,
    // because yielding every time cost about half a beat per cycle of landing
    // rate with all three sources busy, and the port FIFOs absorb the wait.
    reg turn_reg;
    reg cache_turn_reg;

    wire port_write_0 = src_valid[0] && !src_orphan[0];
    wire port_write_1 = src_valid[1] && !src_orphan[1];
    wire port_clash = port_write_0 && port_write_1 && (src_bank[0] == src_bank[1]);
    wire port_win_0 = src_valid[0] && !(port_clash && turn_reg);
    wire port_win_1 = src_valid[1] && !(port_clash && !turn_reg);

    wire [`LG_LAND_ADDR_W-1:0] second_addr = lc_addr + 1'b1;
    wire [2:0] second_bank = second_addr[2:0];
    wire [`LG_DATA_W-1:0] second_data = lc_data[2*`LG_DATA_W-1:`LG_DATA_W];
    wire cache_write = src_valid[2] && !src_orphan[2];
    wire meets_0 = port_write_0 && ((src_bank[0] == src_bank[2]) || (lc_pair && (src_bank[0] == second_bank)));
    wire meets_1 = port_write_1 && ((src_bank[1] == src_bank[2]) || (lc_pair && (src_bank[1] == second_bank)));
    wire cache_clash = cache_write && ((port_win_0 && meets_0) || (port_win_1 && meets_1));
    wire cache_first = cache_clash && cache_turn_reg;

    assign src_take[0]  = port_win_0 && !(cache_first && meets_0);
    assign src_take[1]  = port_win_1 && !(cache_first && meets_1);
    assign src_take[2]  = src_valid[2] && (!cache_clash || cache_first);
    assign port_take[0] = src_take[0];
    assign port_take[1] = src_take[1];
    assign lc_ready     = src_take[2];

    always @(posedge clk) begin
        if (!rst_n) begin
            turn_reg       <= 1'b0;
            cache_turn_reg <= 1'b0;
        end else begin
            if (port_clash) begin
                turn_reg <= !turn_reg;
            end
            if (cache_clash) begin
                cache_turn_reg <= !cache_turn_reg;
            end
        end
    end

    // Banks
    genvar b;
    generate
        for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
            wire write_0 = src_take[0] && port_write_0 && src_bank[0] == b;
            wire write_1 = src_take[1] && port_write_1 && src_bank[1] == b;
            wire write_c = src_take[2] && !src_orphan[2] && src_bank[2] == b;
            wire write_s = src_take[2] && !src_orphan[2] && lc_pair && second_bank == b;
            wire [BANK_ROW_W-1:0] write_row = write_0 ? src_addr[0][`LG_LAND_ADDR_W-1:3] :
                                              write_1 ? src_addr[1][`LG_LAND_ADDR_W-1:3] :
                                              write_c ? src_addr[2][`LG_LAND_ADDR_W-1:3] :
                                                        second_addr[`LG_LAND_ADDR_W-1:3];
            wire [`LG_DATA_W-1:0] write_data = write_0 ? src_data[0] :
                                               write_1 ? src_data[1] :
                                               write_c ? src_data[2] : second_data;

            lg_ram_1r1w #(
                .WIDTH (`LG_DATA_W),
                .DEPTH (1 << BANK_ROW_W),
                .ADDR_W(BANK_ROW_W),
                .GROUPS(1)
            ) u_bank (
                .clk    (clk),
                .wr_en  (write_0 || write_1 || write_c || write_s),
                .wr_mask(1'b1),
                .wr_addr(write_row),
                .wr_data(write_data),
                .rd_en  (bank_rd_en[b]),
                .rd_addr(bank_rd_row[b*BANK_ROW_W+:BANK_ROW_W]),
                .rd_data(bank_rd_data[b*`LG_DATA_W+:`LG_DATA_W])
            );
        end
    endgenerate

    // Entry flags, with the beat counts and first failing responses kept
    // inside the per-entry blocks below
    reg [`LG_NUM_ENTRIES-1:0] error_reg;
    wire [2*`LG_NUM_ENTRIES-1:0] error_resp;
    reg [`LG_NUM_ENTRIES-1:0] pending_reg;

    // Staging, one register per group of entries
    reg [NUM_GROUPS-1:0] stage_valid_reg;
    reg [MEMBER_W-1:0] stage_member_reg[0:NUM_GROUPS-1];
    reg [NUM_GROUPS-1:0] stage_error_reg;
    reg [1:0] stage_resp_reg[0:NUM_GROUPS-1];

    reg ld_valid_reg;
    reg [`LG_ENTRY_W-1:0] ld_entry_reg;
    reg ld_error_reg;
    reg [1:0] ld_resp_reg;

    wire [NUM_GROUPS-1:0] stage_grant;
    wire [GROUP_W-1:0] stage_pick;
    wire stage_any;
    wire ld_load = stage_any && (!ld_valid_reg || ld_ready);

    lg_rr_arb #(
        .N    (NUM_GROUPS),
        .IDX_W(GROUP_W)
    ) u_stage_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (stage_valid_reg),
        .advance    (ld_load),
        .grant      (stage_grant),
        .grant_index(stage_pick),
        .grant_valid(stage_any)
    );

    // Lowest pending entry of each group, as a one-hot vector
    wire [`LG_NUM_ENTRIES-1:0] stage_load;

    genvar g;
    generate
        for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
            wire [GROUP_SIZE-1:0] pending = pending_reg[g*GROUP_SIZE+:GROUP_SIZE];
            wire [GROUP_SIZE-1:0] onehot = pending & ~(pending - 1'b1);
            wire [GROUP_SIZE-1:0] errors = error_reg[g*GROUP_SIZE+:GROUP_SIZE];
            wire load = (|pending) && (!stage_valid_reg[g] || (ld_load && stage_pick == g));
            reg [MEMBER_W-1:0] member;
            reg [1:0] resp;

            always @(*) begin
                member = {MEMBER_W{1'b0}};
                resp   = 2'b00;
                for (i = 0; i < GROUP_SIZE; i = i + 1) begin
                    member = member | ({MEMBER_W{onehot[i]}} & i[MEMBER_W-1:0]);
                    resp   = resp | ({2{onehot[i]}} & error_resp[2*(g*GROUP_SIZE+i)+:2]);
                end
            end

            assign stage_load[g*GROUP_SIZE+:GROUP_SIZE] = {GROUP_SIZE{load}} & onehot;

            always @(posedge clk) begin
                if (!rst_n) begin
                    stage_valid_reg[g] <= 1'b0;
                end else if (load) begin
                    stage_valid_reg[g] <= 1'b1;
                end else if (ld_load && stage_pick == g) begin
                    stage_valid_reg[g] <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (load) begin
                    stage_member_reg[g] <= member;
                    stage_error_reg[g]  <= |(onehot & errors);
                    stage_resp_reg[g]   <= resp;
                end
            end
        end
    endgenerate

    wire src_fail_0 = src_take[0] && src_resp[0][1];
    wire src_fail_1 = src_take[1] && src_resp[1][1];
    wire src_fail_2 = src_take[2] && src_resp[2][1];

    genvar e;
    generate
        for (e = 0; e < `LG_NUM_ENTRIES; e = e + 1) begin : g_entry
            reg [`LG_BEATS_W-1:0] count_reg;
            reg [1:0] error_resp_reg;
            wire hit_0 = src_take[0] && src_entry[0] == e;
            wire hit_1 = src_take[1] && src_entry[1] == e;
            wire hit_2 = src_take[2] && src_entry[2] == e;
            wire hit_drop = drop_valid && drop_entry == e;
            wire [`LG_BEATS_W-1:0] total = hit_0 ? src_beats[0] : hit_1 ? src_beats[1] : hit_2 ? src_beats[2] : drop_total;
            wire [`LG_BEATS_W-1:0] count_next = count_reg + {{(`LG_BEATS_W - 1) {1'b0}}, hit_0}
                                                + {{(`LG_BEATS_W - 1) {1'b0}}, hit_1}
                                                + {{(`LG_BEATS_W - 2) {1'b0}}, hit_2 && lc_pair, hit_2 && !lc_pair}
                                                + (hit_drop ? drop_beats : {`LG_BEATS_W{1'b0}});
            wire complete = (hit_0 || hit_1 || hit_2 || hit_drop) && (count_next == total);
            wire staged = stage_load[e];

            always @(posedge clk) begin
                if (!rst_n) begin
                    count_reg      <= {`LG_BEATS_W{1'b0}};
                    pending_reg[e] <= 1'b0;
                    error_reg[e]   <= 1'b0;
                end else begin
                    count_reg <= complete ? {`LG_BEATS_W{1'b0}} : count_next;
                    if (complete) begin
                        pending_reg[e] <= 1'b1;
                    end else if (staged) begin
                        pending_reg[e] <= 1'b0;
                    end
                    if (staged) begin
                        error_reg[e] <= 1'b0;
                    end else if ((src_fail_0 && hit_0) || (src_fail_1 && hit_1) || (src_fail_2 && hit_2)) begin
                        error_reg[e] <= 1'b1;
                    end
                end
            end

            // First failing response of the entry
            always @(posedge clk) begin
                if (!error_reg[e]) begin
                    if (src_fail_0 && hit_0) begin
                        error_resp_reg <= src_resp[0];
                    end else if (src_fail_1 && hit_1) begin
                        error_resp_reg <= src_resp[1];
                    end else if (src_fail_2 && hit_2) begin
                        error_resp_reg <= src_resp[2];
                    end
                end
            end

            assign error_resp[2*e+:2] = error_resp_reg;
        end
    endgenerate

    // Landed events
    always @(posedge clk) begin
        if (!rst_n) begin
            ld_valid_reg <= 1'b0;
        end else if (ld_load) begin
            ld_valid_reg <= 1'b1;
        end else if (ld_ready) begin
            ld_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (ld_load) begin
            ld_entry_reg <= {stage_pick, stage_member_reg[stage_pick]};
            ld_error_reg <= stage_error_reg[stage_pick];
            ld_resp_reg  <= stage_resp_reg[stage_pick];
        end
    end

    assign ld_valid = ld_valid_reg;
    assign ld_entry = ld_entry_reg;
    assign ld_error = ld_error_reg;
    assign ld_resp  = ld_resp_reg;

    /* verilator lint_off UNUSEDSIGNAL */
    // The port FIFOs never fill, because their hold is raised at half depth,
    // the tag FIFOs move with the data FIFOs, and the stage grant is used by
    // its index.
    wire unused_land = port_in_ready[0] ^ port_in_ready[1] ^ tag_in_ready[0] ^ tag_in_ready[1] ^ tag_valid[0]
                       ^ tag_valid[1] ^ (^tag_count[0]) ^ (^tag_count[1]) ^ (^stage_grant);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
