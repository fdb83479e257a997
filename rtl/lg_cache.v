`include "lg_defines.vh"

// Row cache of 128 sets by 4 ways of 512-byte lines between the tracker and
// lg_fetch. Qualifying requests, invalidation sweep steps and update
// invalidations share a three-stage tag pipeline: the four way tags are read,
// compared, and then the valid, fill-pending and pseudo-LRU flops decide a hit
// (a copy into the landing buffer), a miss with a victim (fetched and filled
// as it lands) or a fetch without a fill, which is also what a hit becomes
// while the copy queue is backed up. Other requests skip the pipeline.
module lg_cache (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       cinv_valid,
    output wire                       cinv_ready,
    input  wire [    `LG_TABLE_W-1:0] cinv_table,
    input  wire [                1:0] cinv_slot_mask,
    input  wire [      `LG_ROW_W-1:0] cinv_first,
    input  wire [     `LG_ROWS_W-1:0] cinv_count,
    output wire                       cinv_done,
    input  wire                       rq_valid,
    output wire                       rq_ready,
    input  wire [    `LG_ENTRY_W-1:0] rq_entry,
    input  wire [    `LG_TABLE_W-1:0] rq_table,
    input  wire                       rq_gen_slot,
    input  wire [      `LG_ROW_W-1:0] rq_row,
    input  wire [    `LG_CHUNK_W-1:0] rq_chunk,
    input  wire [    `LG_BEATS_W-1:0] rq_beats,
    input  wire                       rq_fill,
    output wire                       fq_valid,
    input  wire                       fq_ready,
    output wire [    `LG_ENTRY_W-1:0] fq_entry,
    output wire [    `LG_TABLE_W-1:0] fq_table,
    output wire                       fq_gen_slot,
    output wire [      `LG_ROW_W-1:0] fq_row,
    output wire [    `LG_CHUNK_W-1:0] fq_chunk,
    output wire [    `LG_BEATS_W-1:0] fq_beats,
    output wire                       fq_drop_valid,
    input  wire                       fq_drop_ready,
    output wire [    `LG_ENTRY_W-1:0] fq_drop_entry,
    output wire [    `LG_BEATS_W-1:0] fq_drop_beats,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_nofill,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low landing address bits and the data of a beat are needed
    input  wire                       l0_valid,
    input  wire [    `LG_ENTRY_W-1:0] l0_entry,
    input  wire [`LG_LAND_ADDR_W-1:0] l0_addr,
    input  wire [     `LG_DATA_W-1:0] l0_data,
    input  wire [                1:0] l0_resp,
    input  wire [    `LG_BEATS_W-1:0] l0_beats,
    input  wire                       l1_valid,
    input  wire [    `LG_ENTRY_W-1:0] l1_entry,
    input  wire [`LG_LAND_ADDR_W-1:0] l1_addr,
    input  wire [     `LG_DATA_W-1:0] l1_data,
    input  wire [                1:0] l1_resp,
    input  wire [    `LG_BEATS_W-1:0] l1_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       lc_valid,
    input  wire                       lc_ready,
    output wire [    `LG_ENTRY_W-1:0] lc_entry,
    output wire [`LG_LAND_ADDR_W-1:0] lc_addr,
    output wire                       lc_pair,
    output wire [   2*`LG_DATA_W-1:0] lc_data,
    output wire [                1:0] lc_resp,
    output wire [    `LG_BEATS_W-1:0] lc_beats,
    input  wire                       ld_valid,
    input  wire [    `LG_ENTRY_W-1:0] ld_entry,
    input  wire                       ld_error,
    /* verilator lint_off UNUSEDSIGNAL */
    // The error flag is enough to fail a fill
    input  wire [                1:0] ld_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       uinv_valid,
    output wire                       uinv_ready,
    input  wire [    `LG_TABLE_W-1:0] uinv_table,
    input  wire                       uinv_slot,
    input  wire [      `LG_ROW_W-1:0] uinv_row
);

    localparam SETS = `LG_CACHE_SETS;
    localparam SET_W = `LG_CACHE_SET_W;
    localparam WAYS = `LG_CACHE_WAYS;
    localparam WAY_W = `LG_CACHE_WAY_W;
    localparam LINES = SETS * WAYS;
    localparam TAG_W = `LG_KEY_W - SET_W;
    localparam FQ_W = `LG_ENTRY_W + `LG_TABLE_W + 1 + `LG_ROW_W + `LG_CHUNK_W + `LG_BEATS_W;
    localparam MISS_DEPTH = 8;
    localparam CQ_DEPTH = 8;
    localparam COPY_BACKLOG = `LG_CACHE_COPY_BACKLOG;

    localparam OP_NONE = 2'd0;
    localparam OP_LOOK = 2'd1;
    localparam OP_SWEEP = 2'd2;
    localparam OP_UINV = 2'd3;

    genvar w;
    genvar l;

    // Set index and tag of a key. The set mixes the low row bits with the
    // next seven and the table, and the tag keeps table, slot and row[31:7],
    // so the sweep can rebuild the whole row from tag and set.
    function [SET_W-1:0] set_of;
        input [`LG_TABLE_W-1:0] table_id;
        input slot;
        input [2*SET_W-1:0] row;
        begin
            set_of = row[SET_W-1:0] ^ row[2*SET_W-1:SET_W] ^ {slot, table_id};
        end
    endfunction

    function [WAY_W-1:0] lowest;
        input [WAYS-1:0] vec;
        begin
            casez (vec)
                4'b???1: lowest = 2'd0;
                4'b??10: lowest = 2'd1;
                4'b?100: lowest = 2'd2;
                default: lowest = 2'd3;
            endcase
        end
    endfunction

    // Tree pseudo-LRU: bit 0 points at the victim pair, bits 1 and 2 within it
    function [WAY_W-1:0] plru_victim;
        input [2:0] bits;
        begin
            plru_victim = bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
        end
    endfunction

    function [2:0] plru_touch;
        input [2:0] bits;
        input [WAY_W-1:0] way;
        begin
            plru_touch    = bits;
            plru_touch[0] = !way[1];
            if (way[1]) begin
                plru_touch[2] = !way[0];
            end else begin
                plru_touch[1] = !way[0];
            end
        end
    endfunction

    // Line state
    reg [LINES-1:0] valid_reg;
    reg [LINES-1:0] pending_reg;
    reg [3*SETS-1:0] lru_reg;

    // Sweep state
    reg sweep_active_reg;
    reg sweep_issued_reg;
    reg sweep_turn_reg;
    reg [SET_W-1:0] sweep_set_reg;
    reg [`LG_TABLE_W-1:0] sweep_table_reg;
    reg [1:0] sweep_mask_reg;
    reg [`LG_ROW_W-1:0] sweep_first_reg;
    reg [`LG_ROWS_W-1:0] sweep_count_reg;
    reg uinv_busy_reg;

    wire sweep_busy = cinv_valid || sweep_active_reg;
    wire [`LG_TABLE_W-1:0] block_table = sweep_active_reg ? sweep_table_reg : cinv_table;
    wire [1:0] block_mask = sweep_active_reg ? sweep_mask_reg : cinv_slot_mask;

    // Pipeline registers
    reg [1:0] s1_op_reg;
    reg [SET_W-1:0] s1_set_reg;
    reg [TAG_W-1:0] s1_tag_reg;
    reg [`LG_ENTRY_W-1:0] s1_entry_reg;
    reg [`LG_TABLE_W-1:0] s1_table_reg;
    reg s1_gen_slot_reg;
    reg [`LG_ROW_W-1:0] s1_row_reg;
    reg [`LG_CHUNK_W-1:0] s1_chunk_reg;
    reg [`LG_BEATS_W-1:0] s1_beats_reg;

    reg [1:0] s2_op_reg;
    reg [SET_W-1:0] s2_set_reg;
    reg [TAG_W-1:0] s2_tag_reg;
    reg [`LG_ENTRY_W-1:0] s2_entry_reg;
    reg [`LG_TABLE_W-1:0] s2_table_reg;
    reg s2_gen_slot_reg;
    reg [`LG_ROW_W-1:0] s2_row_reg;
    reg [`LG_CHUNK_W-1:0] s2_chunk_reg;
    reg [`LG_BEATS_W-1:0] s2_beats_reg;
    reg [WAYS-1:0] s2_match_reg;
    reg [WAYS-1:0] s2_ge_reg;
    reg [WAYS*`LG_ROW_W-1:0] s2_diff_reg;

    reg tw_valid_reg;
    reg [SET_W-1:0] tw_set_reg;
    reg [WAY_W-1:0] tw_way_reg;
    reg [TAG_W-1:0] tw_tag_reg;

    // Request split: qualifying requests look up, the rest go straight on
    wire qualify = rq_fill && (rq_beats <= `LG_CACHE_LINE_BEATS);
    wire rq_look = rq_valid && qualify;
    wire bypass_ready;
    wire [3:0] miss_count;
    wire [3:0] cp_count;

    // Stage 0: pick an operation and read the four tags
    wire [1:0] inflight = {1'b0, (s1_op_reg == OP_LOOK)} + {1'b0, (s2_op_reg == OP_LOOK)};
    wire                    credit_ok = ({2'b00, inflight} + miss_count < MISS_DEPTH[3:0])
                                        && ({2'b00, inflight} + cp_count < CQ_DEPTH[3:0]);
    wire tag_free = !tw_valid_reg;
    wire sweep_want = sweep_active_reg && !sweep_issued_reg;
    wire go_uinv = uinv_valid && !uinv_busy_reg && tag_free;
    wire go_look = rq_look && credit_ok && tag_free && !go_uinv && !(sweep_want && sweep_turn_reg);
    wire go_sweep = sweep_want && tag_free && !go_uinv && !go_look;

    reg [SET_W-1:0] s0_set;
    reg [TAG_W-1:0] s0_tag;
    reg [1:0] s0_op;

    always @(*) begin
        s0_op  = OP_NONE;
        s0_set = sweep_set_reg;
        s0_tag = {rq_table, rq_gen_slot, rq_row[`LG_ROW_W-1:SET_W]};
        if (go_uinv) begin
            s0_op  = OP_UINV;
            s0_set = set_of(uinv_table, uinv_slot, uinv_row[2*SET_W-1:0]);
            s0_tag = {uinv_table, uinv_slot, uinv_row[`LG_ROW_W-1:SET_W]};
        end else if (go_look) begin
            s0_op  = OP_LOOK;
            s0_set = set_of(rq_table, rq_gen_slot, rq_row[2*SET_W-1:0]);
        end else if (go_sweep) begin
            s0_op = OP_SWEEP;
        end
    end

    wire [     TAG_W-1:0] tag_rd        [0:WAYS-1];
    wire [WAYS*TAG_W-1:0] tag_word;
    wire [      WAYS-1:0] tag_write_way;

    // Tags of all four ways in one RAM row, a write group per way. A tag write
    // takes its own cycle (tag_free), so the read port never sees a write to
    // the set it reads.
    generate
        for (w = 0; w < WAYS; w = w + 1) begin : g_tag
            assign tag_write_way[w] = (tw_way_reg == w);
            assign tag_rd[w]        = tag_word[w*TAG_W+:TAG_W];
        end
    endgenerate

    lg_ram_1r1w #(
        .WIDTH (WAYS * TAG_W),
        .DEPTH (SETS),
        .ADDR_W(SET_W),
        .GROUPS(WAYS)
    ) u_tags (
        .clk    (clk),
        .wr_en  (tw_valid_reg),
        .wr_mask(tag_write_way),
        .wr_addr(tw_set_reg),
        .wr_data({WAYS{tw_tag_reg}}),
        .rd_en  (s0_op != OP_NONE),
        .rd_addr(s0_set),
        .rd_data(tag_word)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_op_reg <= OP_NONE;
        end else begin
            s1_op_reg <= s0_op;
        end
    end

    always @(posedge clk) begin
        if (s0_op != OP_NONE) begin
            s1_set_reg      <= s0_set;
            s1_tag_reg      <= s0_tag;
            s1_entry_reg    <= rq_entry;
            s1_table_reg    <= rq_table;
            s1_gen_slot_reg <= rq_gen_slot;
            s1_row_reg      <= rq_row;
            s1_chunk_reg    <= rq_chunk;
            s1_beats_reg    <= rq_beats;
        end
    end

    // Stage 1: compare keys, or for a sweep step rebuild each row and take
    // its distance from the first row of the range
    wire [          WAYS-1:0] s1_match;
    wire [          WAYS-1:0] s1_ge;
    wire [WAYS*`LG_ROW_W-1:0] s1_diff;

    generate
        for (w = 0; w < WAYS; w = w + 1) begin : g_cmp
            wire [`LG_TABLE_W-1:0] tag_table = tag_rd[w][TAG_W-1-:`LG_TABLE_W];
            wire tag_slot = tag_rd[w][`LG_ROW_W-SET_W];
            wire [`LG_ROW_W-SET_W-1:0] tag_row = tag_rd[w][`LG_ROW_W-SET_W-1:0];
            wire [SET_W-1:0] row_low = s1_set_reg ^ tag_row[SET_W-1:0] ^ {tag_slot, tag_table};
            wire [`LG_ROW_W-1:0] row = {tag_row, row_low};
            wire in_table = (tag_table == sweep_table_reg) && sweep_mask_reg[tag_slot];

            assign s1_match[w] = (s1_op_reg == OP_SWEEP) ? in_table : (tag_rd[w] == s1_tag_reg);
            assign s1_ge[w] = (row >= sweep_first_reg);
            assign s1_diff[w*`LG_ROW_W+:`LG_ROW_W] = row - sweep_first_reg;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            s2_op_reg <= OP_NONE;
        end else begin
            s2_op_reg <= s1_op_reg;
        end
    end

    always @(posedge clk) begin
        if (s1_op_reg != OP_NONE) begin
            s2_set_reg      <= s1_set_reg;
            s2_tag_reg      <= s1_tag_reg;
            s2_entry_reg    <= s1_entry_reg;
            s2_table_reg    <= s1_table_reg;
            s2_gen_slot_reg <= s1_gen_slot_reg;
            s2_row_reg      <= s1_row_reg;
            s2_chunk_reg    <= s1_chunk_reg;
            s2_beats_reg    <= s1_beats_reg;
            s2_match_reg    <= s1_match;
            s2_ge_reg       <= s1_ge;
            s2_diff_reg     <= s1_diff;
        end
    end

    // Stage 2: decide from the line flops
    wire s2_look = (s2_op_reg == OP_LOOK);
    wire s2_sweep = (s2_op_reg == OP_SWEEP);
    wire s2_uinv = (s2_op_reg == OP_UINV);
    wire [`LG_TABLE_W-1:0] s2_table = s2_tag_reg[TAG_W-1-:`LG_TABLE_W];
    wire s2_slot = s2_tag_reg[`LG_ROW_W-SET_W];
    wire [WAYS-1:0] set_valid = valid_reg[s2_set_reg*WAYS+:WAYS];
    wire [WAYS-1:0] set_pending = pending_reg[s2_set_reg*WAYS+:WAYS];
    wire [2:0] set_lru = lru_reg[s2_set_reg*3+:3];
    wire [WAYS-1:0] copy_busy;

    // Lookups of a table being swept neither hit nor fill
    wire blocked = sweep_busy && (s2_table == block_table) && block_mask[s2_slot];
    wire no_use = blocked || entry_nofill[s2_entry_reg];
    wire [WAYS-1:0] hit_ways = s2_match_reg & set_valid & ~set_pending;
    wire found = s2_look && (hit_ways != {WAYS{1'b0}}) && !no_use;
    wire [WAY_W-1:0] hit_way = lowest(hit_ways);

    // A row found while the copy queue holds its backlog of records is read
    // from memory instead, without a fill. The copy path gives two beats per
    // cycle, and this lets the two read ports carry the rest of a hot stream.
    wire backlog = (cp_count >= COPY_BACKLOG[3:0]);
    wire hit = found && !backlog;

    // A victim is never pending and never has a copy queued
    wire [WAYS-1:0] cand = ~set_pending & ~copy_busy;
    wire [WAYS-1:0] cand_free = cand & ~set_valid;
    wire [WAY_W-1:0] lru_way = plru_victim(set_lru);
    wire [WAY_W-1:0] victim = (cand_free != {WAYS{1'b0}}) ? lowest(
        cand_free
    ) : (cand[lru_way] ? lru_way : lowest(
        cand
    ));
    // A row whose fill is still pending in another way is not filled again
    wire refill = (s2_match_reg & set_pending) != {WAYS{1'b0}};
    wire fill = s2_look && !found && !no_use && !refill && (cand != {WAYS{1'b0}});
    wire miss = s2_look && !hit;

    // Sweep steps clear lines of the table in range, update invalidations the
    // matching line
    reg [WAYS-1:0] in_range;
    integer k;
    always @(*) begin
        for (k = 0; k < WAYS; k = k + 1) begin
            in_range[k] = s2_ge_reg[k] && ({1'b0, s2_diff_reg[k*`LG_ROW_W+:`LG_ROW_W]} < sweep_count_reg);
        end
    end

    wire [WAYS-1:0] clear_ways = s2_sweep ? (s2_match_reg & in_range) : (s2_uinv ? s2_match_reg : {WAYS{1'b0}});
    wire [WAYS-1:0] victim_bit = fill ? ({{(WAYS - 1) {1'b0}}, 1'b1} << victim) : {WAYS{1'b0}};

    // Line results from the fill side
    wire val_valid;
    wire [SET_W-1:0] val_set;
    wire [WAY_W-1:0] val_way;
    wire val_ok;
    wire val_good = val_valid && val_ok && !sweep_busy && !(s2_uinv && (s2_set_reg == val_set));

    generate
        for (l = 0; l < LINES; l = l + 1) begin : g_line
            localparam integer LINE_SET = l / WAYS;
            localparam integer LINE_WAY = l % WAYS;
            wire at_s2 = (s2_set_reg == LINE_SET[SET_W-1:0]);
            wire at_val = val_valid && (val_set == LINE_SET[SET_W-1:0]) && (val_way == LINE_WAY[WAY_W-1:0]);
            wire clear = at_s2 && (clear_ways[l%WAYS] || victim_bit[l%WAYS]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    valid_reg[l]   <= 1'b0;
                    pending_reg[l] <= 1'b0;
                end else begin
                    if (clear) begin
                        valid_reg[l] <= 1'b0;
                    end else if (at_val && val_good) begin
                        valid_reg[l] <= 1'b1;
                    end
                    if (at_s2 && victim_bit[l%WAYS]) begin
                        pending_reg[l] <= 1'b1;
                    end else if (at_val) begin
                        pending_reg[l] <= 1'b0;
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            lru_reg <= {(3 * SETS) {1'b0}};
        end else if (found) begin
            lru_reg[s2_set_reg*3+:3] <= plru_touch(set_lru, hit_way);
        end else if (fill) begin
            lru_reg[s2_set_reg*3+:3] <= plru_touch(set_lru, victim);
        end
    end

    // Stage 3: the victim's new tag
    always @(posedge clk) begin
        if (!rst_n) begin
            tw_valid_reg <= 1'b0;
        end else begin
            tw_valid_reg <= fill;
        end
    end

    always @(posedge clk) begin
        if (fill) begin
            tw_set_reg <= s2_set_reg;
            tw_way_reg <= victim;
            tw_tag_reg <= s2_tag_reg;
        end
    end

    // Sweep sequencing
    assign cinv_ready = rst_n && !sweep_active_reg;
    assign cinv_done  = s2_sweep && (s2_set_reg == SETS[SET_W-1:0] - 1'b1);

    always @(posedge clk) begin
        if (!rst_n) begin
            sweep_active_reg <= 1'b0;
            sweep_issued_reg <= 1'b0;
            sweep_turn_reg   <= 1'b0;
            sweep_set_reg    <= {SET_W{1'b0}};
            sweep_table_reg  <= {`LG_TABLE_W{1'b0}};
            sweep_mask_reg   <= 2'b00;
            sweep_first_reg  <= {`LG_ROW_W{1'b0}};
            sweep_count_reg  <= {`LG_ROWS_W{1'b0}};
        end else begin
            if (cinv_valid && cinv_ready) begin
                sweep_active_reg <= 1'b1;
                sweep_issued_reg <= 1'b0;
                sweep_set_reg    <= {SET_W{1'b0}};
                sweep_table_reg  <= cinv_table;
                sweep_mask_reg   <= cinv_slot_mask;
                sweep_first_reg  <= cinv_first;
                sweep_count_reg  <= cinv_count;
            end else if (cinv_done) begin
                sweep_active_reg <= 1'b0;
            end
            if (go_sweep) begin
                sweep_set_reg <= sweep_set_reg + 1'b1;
                if (sweep_set_reg == SETS[SET_W-1:0] - 1'b1) begin
                    sweep_issued_reg <= 1'b1;
                end
            end
            // Lookups and sweep steps take turns while both wait
            if (go_look) begin
                sweep_turn_reg <= 1'b1;
            end else if (go_sweep) begin
                sweep_turn_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            uinv_busy_reg <= 1'b0;
        end else if (go_uinv) begin
            uinv_busy_reg <= 1'b1;
        end else if (s2_uinv) begin
            uinv_busy_reg <= 1'b0;
        end
    end

    assign uinv_ready = rst_n && s2_uinv;

    // Fill side
    wire [             1:0] wq_valid;
    wire [             1:0] wq_pop;
    wire [             5:0] wq_bank;
    wire [            17:0] wq_addr;
    wire [2*`LG_DATA_W-1:0] wq_data;

    lg_cache_fill u_fill (
        .clk           (clk),
        .rst_n         (rst_n),
        .start_valid   (fill),
        .start_entry   (s2_entry_reg),
        .start_set     (s2_set_reg),
        .start_way     (victim),
        .start_chunk   (s2_chunk_reg[1:0]),
        .l0_valid      (l0_valid),
        .l0_entry      (l0_entry),
        .l0_addr       (l0_addr[2:0]),
        .l0_data       (l0_data),
        .l0_resp       (l0_resp),
        .l1_valid      (l1_valid),
        .l1_entry      (l1_entry),
        .l1_addr       (l1_addr[2:0]),
        .l1_data       (l1_data),
        .l1_resp       (l1_resp),
        .ld_valid      (ld_valid),
        .ld_entry      (ld_entry),
        .ld_error      (ld_error),
        .entry_orphan  (entry_orphan),
        .entry_nofill  (entry_nofill),
        .kill_all      (sweep_busy),
        .kill_set_valid(s2_uinv),
        .kill_set      (s2_set_reg),
        .wq_valid      (wq_valid),
        .wq_pop        (wq_pop),
        .wq_bank       (wq_bank),
        .wq_addr       (wq_addr),
        .wq_data       (wq_data),
        .val_valid     (val_valid),
        .val_set       (val_set),
        .val_way       (val_way),
        .val_ok        (val_ok)
    );

    // Data banks and hit copies
    lg_cache_data u_data (
        .clk      (clk),
        .rst_n    (rst_n),
        .cp_valid (hit),
        .cp_entry (s2_entry_reg),
        .cp_chunk (s2_chunk_reg),
        .cp_beats (s2_beats_reg),
        .cp_set   (s2_set_reg),
        .cp_way   (hit_way),
        .cp_count (cp_count),
        .busy_set (s2_set_reg),
        .busy_ways(copy_busy),
        .wq_valid (wq_valid),
        .wq_pop   (wq_pop),
        .wq_bank  (wq_bank),
        .wq_addr  (wq_addr),
        .wq_data  (wq_data),
        .lc_valid (lc_valid),
        .lc_ready (lc_ready),
        .lc_entry (lc_entry),
        .lc_addr  (lc_addr),
        .lc_pair  (lc_pair),
        .lc_data  (lc_data),
        .lc_resp  (lc_resp),
        .lc_beats (lc_beats)
    );

    // Misses and passed requests to lg_fetch
    wire miss_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    // Credits keep the miss FIFO from filling, and the checker watches both
    wire miss_ready;
    wire [1:0] bypass_count;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [FQ_W-1:0] miss_data;
    wire bypass_valid;
    wire [FQ_W-1:0] bypass_data;
    wire miss_drop_valid;
    wire miss_drop_ready;
    wire [`LG_ENTRY_W-1:0] miss_drop_entry;
    wire [`LG_BEATS_W-1:0] miss_drop_beats;
    wire bypass_drop_valid;
    wire bypass_drop_ready;
    wire [`LG_ENTRY_W-1:0] bypass_drop_entry;
    wire [`LG_BEATS_W-1:0] bypass_drop_beats;
    reg fq_turn_reg;
    reg hold_valid_reg;
    reg hold_miss_reg;

    // An offer is held until taken unless its request was dropped as an
    // orphan, and then the other FIFO may be offered instead.
    wire hold = hold_valid_reg && (hold_miss_reg ? miss_valid : bypass_valid);
    wire pick_miss = hold ? hold_miss_reg : (miss_valid && (!bypass_valid || fq_turn_reg));
    wire miss_pop = fq_ready && pick_miss;
    wire bypass_pop = fq_ready && !pick_miss;

    lg_drop_fifo #(
        .WIDTH      (FQ_W),
        .DEPTH      (MISS_DEPTH),
        .ADDR_W     (3),
        .NUM_ENTRIES(`LG_NUM_ENTRIES),
        .ENTRY_W    (`LG_ENTRY_W),
        .ENTRY_LSB  (FQ_W - `LG_ENTRY_W),
        .BEATS_W    (`LG_BEATS_W),
        .BEATS_LSB  (0)
    ) u_miss_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(miss),
        .s_ready(miss_ready),
        .s_data({
            s2_entry_reg, s2_table_reg, s2_gen_slot_reg, s2_row_reg, s2_chunk_reg, s2_beats_reg
        }),
        .m_valid(miss_valid),
        .m_ready(miss_pop),
        .m_data(miss_data),
        .count(miss_count),
        .entry_orphan(entry_orphan),
        .drop_valid(miss_drop_valid),
        .drop_ready(miss_drop_ready),
        .drop_entry(miss_drop_entry),
        .drop_beats(miss_drop_beats)
    );

    lg_drop_fifo #(
        .WIDTH      (FQ_W),
        .DEPTH      (2),
        .ADDR_W     (1),
        .NUM_ENTRIES(`LG_NUM_ENTRIES),
        .ENTRY_W    (`LG_ENTRY_W),
        .ENTRY_LSB  (FQ_W - `LG_ENTRY_W),
        .BEATS_W    (`LG_BEATS_W),
        .BEATS_LSB  (0)
    ) u_bypass_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .s_valid     (rq_valid && !qualify),
        .s_ready     (bypass_ready),
        .s_data      ({rq_entry, rq_table, rq_gen_slot, rq_row, rq_chunk, rq_beats}),
        .m_valid     (bypass_valid),
        .m_ready     (bypass_pop),
        .m_data      (bypass_data),
        .count       (bypass_count),
        .entry_orphan(entry_orphan),
        .drop_valid  (bypass_drop_valid),
        .drop_ready  (bypass_drop_ready),
        .drop_entry  (bypass_drop_entry),
        .drop_beats  (bypass_drop_beats)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            fq_turn_reg    <= 1'b0;
            hold_valid_reg <= 1'b0;
            hold_miss_reg  <= 1'b0;
        end else begin
            hold_valid_reg <= fq_valid && !fq_ready;
            hold_miss_reg  <= pick_miss;
            if (fq_valid && fq_ready && miss_valid && bypass_valid) begin
                fq_turn_reg <= !pick_miss;
            end
        end
    end

    // Orphan drops of both FIFOs, the miss FIFO first. The two hold ten
    // requests at most, so a fixed order is enough.
    assign miss_drop_ready = fq_drop_ready;
    assign bypass_drop_ready = fq_drop_ready && !miss_drop_valid;

    assign fq_drop_valid = rst_n && (miss_drop_valid || bypass_drop_valid);
    assign fq_drop_entry = miss_drop_valid ? miss_drop_entry : bypass_drop_entry;
    assign fq_drop_beats = miss_drop_valid ? miss_drop_beats : bypass_drop_beats;

    assign rq_ready = rst_n && (qualify ? go_look : bypass_ready);
    assign fq_valid = rst_n && (miss_valid || bypass_valid);
    assign {fq_entry, fq_table, fq_gen_slot, fq_row, fq_chunk, fq_beats} = pick_miss ? miss_data : bypass_data;

endmodule
