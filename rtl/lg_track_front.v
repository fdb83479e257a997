`include "lg_defines.vh"

// Lookup front of the tracker, stages T0 to T2. T0 hashes the key into one of
// 128 buckets (fewer in the small formal build) and matches it against every
// hazard key, T1 reads the bucket's keys, list tails and first chunks, and T2
// compares them, with the last two T3 writes forwarded, and reads the entry
// flops to choose a way to merge into or to allocate. T3 and its commit live
// in lg_track.
module lg_track_front #(
    parameter BUCKET_W    = `LG_ENTRY_W - 2,
    parameter WAY_W       = 2,
    parameter ENTRY_W     = BUCKET_W + WAY_W,
    parameter NUM_ENTRIES = 1 << ENTRY_W,
    parameter CHUNK_W     = `LG_CHUNK_W,
    parameter NUM_CHUNKS  = 1 << CHUNK_W
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                init_done,
    input  wire                                advance,
    // Lookups
    input  wire                                lk_valid,
    output wire                                lk_ready,
    input  wire [               `LG_JOB_W-1:0] lk_job,
    input  wire                                lk_cache,
    input  wire [              `LG_LANE_W-1:0] lk_lane,
    input  wire                                lk_bank,
    input  wire [               `LG_WIN_W-1:0] lk_slot,
    input  wire [             `LG_TABLE_W-1:0] lk_table,
    input  wire                                lk_gen_slot,
    input  wire [               `LG_ROW_W-1:0] lk_row,
    input  wire [             `LG_BEATS_W-1:0] lk_beats,
    input  wire                                ul_valid,
    output wire                                ul_ready,
    input  wire [             `LG_USLOT_W-1:0] ul_slot,
    input  wire [               `LG_JOB_W-1:0] ul_job,
    input  wire [             `LG_TABLE_W-1:0] ul_table,
    input  wire                                ul_gen_slot,
    input  wire [               `LG_ROW_W-1:0] ul_row,
    input  wire [             `LG_BEATS_W-1:0] ul_beats,
    // Invalidate of table slots
    input  wire                                inv_valid,
    input  wire [             `LG_TABLE_W-1:0] inv_table,
    input  wire [                         1:0] inv_slot_mask,
    // Hazard keys and the take in T3
    input  wire [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    input  wire                                take_valid,
    input  wire [             `LG_USLOT_W-1:0] take_slot,
    // T3 and its commit
    input  wire                                commit,
    input  wire                                t3_update,
    input  wire                                t3_hashed,
    input  wire                                t3_merge,
    input  wire [             `LG_QUEUE_W-1:0] t3_queue,
    input  wire [               `LG_KEY_W-1:0] t3_key,
    input  wire [                BUCKET_W-1:0] t3_bucket,
    input  wire [                   WAY_W-1:0] t3_way,
    input  wire [            `LG_WAITER_W-1:0] t3_waiter,
    input  wire                                alloc_valid,
    input  wire [                 ENTRY_W-1:0] alloc_entry,
    input  wire                                alloc_wait,
    input  wire [                 CHUNK_W-1:0] ring_head,
    // Entry flops and landing
    input  wire [             NUM_ENTRIES-1:0] e_live,
    input  wire [             NUM_ENTRIES-1:0] e_open,
    input  wire [             NUM_ENTRIES-1:0] e_nomerge,
    input  wire [             NUM_ENTRIES-1:0] e_hashed,
    input  wire [             NUM_ENTRIES-1:0] e_waiting,
    input  wire [             NUM_ENTRIES-1:0] e_wait_foreign,
    input  wire [             NUM_ENTRIES-1:0] e_mark_now,
    input  wire [             NUM_ENTRIES-1:0] e_landed,
    input  wire [             NUM_ENTRIES-1:0] e_freeable,
    input  wire                                ld_valid,
    input  wire [                 ENTRY_W-1:0] ld_entry,
    input  wire                                ld_error,
    // T2 out to T3
    output wire                                s2_valid,
    output wire                                s2_update,
    output wire [             `LG_USLOT_W-1:0] s2_uslot,
    output wire [               `LG_JOB_W-1:0] s2_job,
    output wire                                s2_cache,
    output wire                                s2_stale,
    output wire [            `LG_WAITER_W-1:0] s2_waiter,
    output wire [               `LG_KEY_W-1:0] s2_key,
    output wire [                BUCKET_W-1:0] s2_bucket,
    output wire [             `LG_BEATS_W-1:0] s2_beats,
    output wire [          `LG_NUM_USLOTS-1:0] s2_match,
    output wire                                s2_merge,
    output wire                                s2_direct,
    output wire                                s2_hashed,
    output wire [                   WAY_W-1:0] s2_way,
    output wire [            `LG_WAITER_W-1:0] s2_tail,
    output wire [                 CHUNK_W-1:0] s2_chunk,
    output wire [              (1<<WAY_W)-1:0] s2_take_ways,
    output wire [          `LG_NUM_QUEUES-1:0] front_q_busy
);

    localparam NUM_USLOTS = `LG_NUM_USLOTS;
    localparam KEY_W = `LG_KEY_W;
    localparam NUM_BUCKETS = 1 << BUCKET_W;
    localparam WAYS = 1 << WAY_W;
    localparam [CHUNK_W:0] MERGE_REACH = NUM_CHUNKS / 2;

    integer                    i;
    integer                    w;

    // Stage registers
    reg                        s0_valid_reg;
    reg                        s0_update_reg;
    reg     [ `LG_USLOT_W-1:0] s0_uslot_reg;
    reg     [   `LG_JOB_W-1:0] s0_job_reg;
    reg                        s0_cache_reg;
    reg                        s0_stale_reg;
    reg     [`LG_WAITER_W-1:0] s0_waiter_reg;
    reg     [ `LG_TABLE_W-1:0] s0_table_reg;
    reg                        s0_gen_reg;
    reg     [   `LG_ROW_W-1:0] s0_row_reg;
    reg     [ `LG_BEATS_W-1:0] s0_beats_reg;

    reg                        s1_valid_reg;
    reg                        s1_update_reg;
    reg     [ `LG_USLOT_W-1:0] s1_uslot_reg;
    reg     [   `LG_JOB_W-1:0] s1_job_reg;
    reg                        s1_cache_reg;
    reg                        s1_stale_reg;
    reg     [`LG_WAITER_W-1:0] s1_waiter_reg;
    reg     [       KEY_W-1:0] s1_key_reg;
    reg     [    BUCKET_W-1:0] s1_bucket_reg;
    reg     [ `LG_BEATS_W-1:0] s1_beats_reg;
    reg     [  NUM_USLOTS-1:0] s1_match_reg;

    reg                        s2_valid_reg;
    reg                        s2_update_reg;
    reg     [ `LG_USLOT_W-1:0] s2_uslot_reg;
    reg     [   `LG_JOB_W-1:0] s2_job_reg;
    reg                        s2_cache_reg;
    reg                        s2_stale_reg;
    reg     [`LG_WAITER_W-1:0] s2_waiter_reg;
    reg     [       KEY_W-1:0] s2_key_reg;
    reg     [    BUCKET_W-1:0] s2_bucket_reg;
    reg     [ `LG_BEATS_W-1:0] s2_beats_reg;
    reg     [  NUM_USLOTS-1:0] s2_match_reg;

    // Last committed bucket write, kept across stalls
    reg                        hist_valid_reg;
    reg                        hist_key_reg_valid;
    reg     [    BUCKET_W-1:0] hist_bucket_reg;
    reg     [       WAY_W-1:0] hist_way_reg;
    reg     [       KEY_W-1:0] hist_key_reg;
    reg     [`LG_WAITER_W-1:0] hist_tail_reg;
    reg     [     CHUNK_W-1:0] hist_chunk_reg;

    wire                       s0_accept = rst_n && init_done && (!s0_valid_reg || advance);

    assign ul_ready = s0_accept;
    assign lk_ready = s0_accept && !ul_valid;
    wire in_take = ul_valid && ul_ready;
    wire lk_take = lk_valid && lk_ready;

    // T0: key, bucket and hazard match
    wire [KEY_W-1:0] s0_key = {s0_table_reg, s0_gen_reg, s0_row_reg};
    wire [          6:0] s0_hash = s0_row_reg[6:0] ^ s0_row_reg[13:7] ^ s0_row_reg[20:14]
                                   ^ s0_row_reg[27:21] ^ {3'b000, s0_row_reg[31:28]}
                                   ^ {s0_table_reg, s0_gen_reg};
    wire [BUCKET_W-1:0] s0_bucket = s0_hash[BUCKET_W-1:0];

    // A slot taken in T3 this cycle gets its new key compared in every stage
    wire [KEY_W-1:0] take_key = t3_key;
    reg [NUM_USLOTS-1:0] s0_match;
    reg [NUM_USLOTS-1:0] s1_match_fwd;
    reg [NUM_USLOTS-1:0] s2_match_fwd;
    always @(*) begin
        for (i = 0; i < NUM_USLOTS; i = i + 1) begin
            s0_match[i]     = (s0_key == haz_key[i*KEY_W+:KEY_W]);
            s1_match_fwd[i] = s1_match_reg[i];
            s2_match_fwd[i] = s2_match_reg[i];
            if (take_valid && ({{(32 - `LG_USLOT_W) {1'b0}}, take_slot} == i)) begin
                s0_match[i]     = (s0_key == take_key);
                s1_match_fwd[i] = (s1_key_reg == take_key);
                s2_match_fwd[i] = (s2_key_reg == take_key);
            end
        end
    end

    // Bucket RAMs: key, list tail and first chunk of each way
    wire [       WAYS*KEY_W-1:0] key_rd;
    wire [WAYS*`LG_WAITER_W-1:0] tail_rd;
    wire [     WAYS*CHUNK_W-1:0] chunk_rd;
    wire                         key_wr = alloc_valid && t3_hashed;
    wire                         tail_wr = commit && t3_hashed;
    wire [             WAYS-1:0] way_mask = {{(WAYS - 1) {1'b0}}, 1'b1} << t3_way;

    lg_ram_1r1w #(
        .WIDTH (WAYS * KEY_W),
        .DEPTH (NUM_BUCKETS),
        .ADDR_W(BUCKET_W),
        .GROUPS(WAYS)
    ) u_key_ram (
        .clk    (clk),
        .wr_en  (key_wr),
        .wr_mask(way_mask),
        .wr_addr(t3_bucket),
        .wr_data({WAYS{t3_key}}),
        .rd_en  (s1_valid_reg && advance),
        .rd_addr(s1_bucket_reg),
        .rd_data(key_rd)
    );

    lg_ram_1r1w #(
        .WIDTH (WAYS * `LG_WAITER_W),
        .DEPTH (NUM_BUCKETS),
        .ADDR_W(BUCKET_W),
        .GROUPS(WAYS)
    ) u_tail_ram (
        .clk    (clk),
        .wr_en  (tail_wr),
        .wr_mask(way_mask),
        .wr_addr(t3_bucket),
        .wr_data({WAYS{t3_waiter}}),
        .rd_en  (s1_valid_reg && advance),
        .rd_addr(s1_bucket_reg),
        .rd_data(tail_rd)
    );

    lg_ram_1r1w #(
        .WIDTH (WAYS * CHUNK_W),
        .DEPTH (NUM_BUCKETS),
        .ADDR_W(BUCKET_W),
        .GROUPS(WAYS)
    ) u_chunk_ram (
        .clk    (clk),
        .wr_en  (key_wr),
        .wr_mask(way_mask),
        .wr_addr(t3_bucket),
        .wr_data({WAYS{ring_head}}),
        .rd_en  (s1_valid_reg && advance),
        .rd_addr(s1_bucket_reg),
        .rd_data(chunk_rd)
    );

    // T2: compare the bucket with the write history and the entry flops,
    // forwarding this cycle's commit, landing and marks
    reg  [        WAYS-1:0] way_match;
    reg  [        WAYS-1:0] way_hit;
    reg  [        WAYS-1:0] way_free;
    reg  [        WAYS-1:0] way_key_same;
    reg  [        WAYS-1:0] way_direct;
    reg  [       KEY_W-1:0] way_key                                            [0:WAYS-1];
    reg  [`LG_WAITER_W-1:0] way_tail                                           [0:WAYS-1];
    reg  [     CHUNK_W-1:0] way_chunk                                          [0:WAYS-1];
    reg  [     CHUNK_W-1:0] way_behind;
    reg  [     ENTRY_W-1:0] way_entry;
    reg                     fwd_alloc;
    reg                     fwd_live;
    reg                     fwd_hashed;
    reg                     fwd_open;
    reg                     fwd_nomerge;
    reg                     fwd_foreign;
    reg                     fwd_landing;
    reg                     hit_found;
    reg  [       WAY_W-1:0] hit_way;
    reg                     free_way_found;
    reg  [       WAY_W-1:0] free_way;

    wire                    hist0_valid = commit && t3_hashed;
    wire                    hist0_key_valid = commit && t3_hashed && !t3_merge;
    wire                    t3_key_same = (t3_key == s2_key_reg);

    always @(*) begin
        hit_found      = 1'b0;
        hit_way        = {WAY_W{1'b0}};
        free_way_found = 1'b0;
        free_way       = {WAY_W{1'b0}};
        for (w = 0; w < WAYS; w = w + 1) begin
            way_entry    = {s2_bucket_reg, w[WAY_W-1:0]};

            // Newest key, tail and chunk of the way. The key written by this
            // cycle's commit is compared ahead of it, and the commit only
            // selects the result.
            way_key[w]   = key_rd[w*KEY_W+:KEY_W];
            way_tail[w]  = tail_rd[w*`LG_WAITER_W+:`LG_WAITER_W];
            way_chunk[w] = chunk_rd[w*CHUNK_W+:CHUNK_W];
            if (hist_valid_reg && (hist_bucket_reg == s2_bucket_reg) && (hist_way_reg == w[WAY_W-1:0])) begin
                way_tail[w] = hist_tail_reg;
                if (hist_key_reg_valid) begin
                    way_key[w]   = hist_key_reg;
                    way_chunk[w] = hist_chunk_reg;
                end
            end
            way_key_same[w] = (way_key[w] == s2_key_reg);
            if (hist0_valid && (t3_bucket == s2_bucket_reg) && (t3_way == w[WAY_W-1:0])) begin
                way_tail[w] = t3_waiter;
                if (hist0_key_valid) begin
                    way_key_same[w] = t3_key_same;
                    way_chunk[w]    = ring_head;
                end
            end

            // Entry flops with this cycle's events
            fwd_alloc = alloc_valid && (alloc_entry == way_entry);
            fwd_landing = ld_valid && (ld_entry == way_entry);
            fwd_live = e_live[way_entry] || fwd_alloc;
            fwd_hashed = fwd_alloc ? t3_hashed : e_hashed[way_entry];
            fwd_open = (fwd_alloc || e_open[way_entry]) && !(fwd_landing && ld_error);
            fwd_nomerge = (fwd_alloc ? t3_update : e_nomerge[way_entry]) || e_mark_now[way_entry];

            // A WAIT_WRITE entry holds the waiters of one queue only, so that
            // an abort can walk it at once. A lookup of another queue
            // allocates an entry of its own.
            fwd_foreign = fwd_alloc ? (alloc_wait && (t3_queue != s2_job_reg[`LG_JOB_W-1:1]))
                                    : e_wait_foreign[way_entry];

            // Merges stop once the ring head is half the ring past the
            // entry's chunks, so a hot landed entry cannot hold the tail of
            // the ring for ever.
            way_behind = ring_head - way_chunk[w];

            way_match[w] = fwd_live && fwd_hashed && way_key_same[w];
            way_hit[w]   = way_match[w] && fwd_open && !fwd_nomerge && !fwd_foreign
                           && !(s2_update_reg && e_waiting[way_entry] && !fwd_alloc)
                           && (fwd_alloc || (!e_freeable[way_entry] && (way_behind < MERGE_REACH[CHUNK_W-1:0])));
            way_direct[w] = !fwd_alloc && (e_landed[way_entry] || fwd_landing);
            way_free[w] = !fwd_live;
        end
        for (w = WAYS - 1; w >= 0; w = w - 1) begin
            if (way_hit[w]) begin
                hit_found = 1'b1;
                hit_way   = w[WAY_W-1:0];
            end
            if (way_free[w]) begin
                free_way_found = 1'b1;
                free_way       = w[WAY_W-1:0];
            end
        end
    end

    // Invalidates met in T0 to T2
    //
    // A lookup that an invalidate of its table slot passes here allocates
    // its entry no-merge and no-fill, as if the entry had been live then.
    // Otherwise a lookup of an ended bag could open an entry of a redefined
    // slot, with the old span, to lookups of the new definition.
    function inv_hits;
        input [`LG_TABLE_W-1:0] table_num;
        input gen_slot;
        begin
            inv_hits = inv_valid && (table_num == inv_table) && inv_slot_mask[gen_slot];
        end
    endfunction

    wire in_inv = in_take ? inv_hits(ul_table, ul_gen_slot) : inv_hits(lk_table, lk_gen_slot);
    wire s0_inv = s0_stale_reg || inv_hits(s0_table_reg, s0_gen_reg);
    wire s1_inv = s1_stale_reg || inv_hits(s1_key_reg[KEY_W-1-:`LG_TABLE_W], s1_key_reg[`LG_ROW_W]);
    wire s2_inv = s2_stale_reg || inv_hits(s2_key_reg[KEY_W-1-:`LG_TABLE_W], s2_key_reg[`LG_ROW_W]);

    // Pipeline registers
    always @(posedge clk) begin
        if (!rst_n) begin
            s0_valid_reg   <= 1'b0;
            s1_valid_reg   <= 1'b0;
            s2_valid_reg   <= 1'b0;
            s0_stale_reg   <= 1'b0;
            s1_stale_reg   <= 1'b0;
            s2_stale_reg   <= 1'b0;
            hist_valid_reg <= 1'b0;
        end else begin
            if (s0_accept) begin
                s0_valid_reg <= in_take || lk_take;
                s0_stale_reg <= in_inv;
            end else begin
                s0_stale_reg <= s0_inv;
            end
            if (advance) begin
                s1_valid_reg <= s0_valid_reg;
                s2_valid_reg <= s1_valid_reg;
                s1_stale_reg <= s0_inv;
                s2_stale_reg <= s1_inv;
            end else begin
                s1_stale_reg <= s1_inv;
                s2_stale_reg <= s2_inv;
            end
            if (hist0_valid) begin
                hist_valid_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (s0_accept) begin
            if (in_take) begin
                s0_update_reg <= 1'b1;
                s0_uslot_reg  <= ul_slot;
                s0_job_reg    <= ul_job;
                s0_cache_reg  <= 1'b0;
                s0_waiter_reg <= {1'b1, {(`LG_WAITER_W - 1 - `LG_USLOT_W) {1'b0}}, ul_slot};
                s0_table_reg  <= ul_table;
                s0_gen_reg    <= ul_gen_slot;
                s0_row_reg    <= ul_row;
                s0_beats_reg  <= ul_beats;
            end else begin
                s0_update_reg <= 1'b0;
                s0_uslot_reg  <= {`LG_USLOT_W{1'b0}};
                s0_job_reg    <= lk_job;
                s0_cache_reg  <= lk_cache;
                s0_waiter_reg <= {1'b0, lk_lane, lk_bank, lk_slot};
                s0_table_reg  <= lk_table;
                s0_gen_reg    <= lk_gen_slot;
                s0_row_reg    <= lk_row;
                s0_beats_reg  <= lk_beats;
            end
        end

        if (advance) begin
            s1_update_reg <= s0_update_reg;
            s1_uslot_reg  <= s0_uslot_reg;
            s1_job_reg    <= s0_job_reg;
            s1_cache_reg  <= s0_cache_reg;
            s1_waiter_reg <= s0_waiter_reg;
            s1_key_reg    <= s0_key;
            s1_bucket_reg <= s0_bucket;
            s1_beats_reg  <= s0_beats_reg;
            s1_match_reg  <= s0_match;

            s2_update_reg <= s1_update_reg;
            s2_uslot_reg  <= s1_uslot_reg;
            s2_job_reg    <= s1_job_reg;
            s2_cache_reg  <= s1_cache_reg;
            s2_waiter_reg <= s1_waiter_reg;
            s2_key_reg    <= s1_key_reg;
            s2_bucket_reg <= s1_bucket_reg;
            s2_beats_reg  <= s1_beats_reg;
            s2_match_reg  <= s1_match_fwd;
        end else begin
            s1_match_reg <= s1_match_fwd;
            s2_match_reg <= s2_match_fwd;
        end

        if (hist0_valid) begin
            hist_key_reg_valid <= hist0_key_valid;
            hist_bucket_reg    <= t3_bucket;
            hist_way_reg       <= t3_way;
            hist_key_reg       <= t3_key;
            hist_tail_reg      <= t3_waiter;
            if (hist0_key_valid) begin
                hist_chunk_reg <= ring_head;
            end
        end
    end

    // Queues with a lookup in T0 to T2
    reg [`LG_NUM_QUEUES-1:0] stage_busy;
    always @(*) begin
        stage_busy = {`LG_NUM_QUEUES{1'b0}};
        if (s0_valid_reg) begin
            stage_busy[s0_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
        if (s1_valid_reg) begin
            stage_busy[s1_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
        if (s2_valid_reg) begin
            stage_busy[s2_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
    end

    assign s2_valid     = s2_valid_reg;
    assign s2_update    = s2_update_reg;
    assign s2_uslot     = s2_uslot_reg;
    assign s2_job       = s2_job_reg;
    assign s2_cache     = s2_cache_reg;
    assign s2_stale     = s2_inv;
    assign s2_waiter    = s2_waiter_reg;
    assign s2_key       = s2_key_reg;
    assign s2_bucket    = s2_bucket_reg;
    assign s2_beats     = s2_beats_reg;
    assign s2_match     = s2_match_fwd;
    assign s2_merge     = hit_found;
    assign s2_direct    = hit_found && way_direct[hit_way];
    assign s2_hashed    = hit_found || free_way_found;
    assign s2_way       = hit_found ? hit_way : free_way;
    assign s2_tail      = way_tail[hit_way];
    assign s2_chunk     = way_chunk[hit_way];
    assign s2_take_ways = way_match;
    assign front_q_busy = stage_busy;

endmodule
