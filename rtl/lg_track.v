`include "lg_defines.vh"

// Read tracker. A lookup is hashed into one of 128 buckets of four ways in T0,
// T1 reads the bucket's keys and list tails, T2 compares them (and the last two
// key writes) and reads the entry flops to merge or allocate, and T3 repeats
// the hazard check and writes the key, entry and waiter link. Landed entries
// are walked one waiter per cycle and freed once every waiter has reported.
module lg_track (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                abort_valid,
    input  wire [          `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [          `LG_NUM_QUEUES-1:0] abort_active,
    output wire [          `LG_NUM_QUEUES-1:0] track_q_busy,
    input  wire                                inv_valid,
    input  wire [             `LG_TABLE_W-1:0] inv_table,
    input  wire [                         1:0] inv_slot_mask,
    input  wire [          `LG_NUM_USLOTS-1:0] haz_valid,
    input  wire [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    output wire                                haz_take_valid,
    output wire [             `LG_USLOT_W-1:0] haz_take_slot,
    output wire [               `LG_KEY_W-1:0] haz_take_key,
    output wire [          `LG_NUM_USLOTS-1:0] haz_write_ok,
    input  wire [   `LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    output wire                                trk_init_done,
    input  wire                                lk_valid,
    output wire                                lk_ready,
    input  wire [               `LG_JOB_W-1:0] lk_job,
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
    output wire                                rq_valid,
    input  wire                                rq_ready,
    output wire [             `LG_ENTRY_W-1:0] rq_entry,
    output wire [               `LG_JOB_W-1:0] rq_job,
    output wire [             `LG_TABLE_W-1:0] rq_table,
    output wire                                rq_gen_slot,
    output wire [               `LG_ROW_W-1:0] rq_row,
    output wire [             `LG_CHUNK_W-1:0] rq_chunk,
    output wire [             `LG_BEATS_W-1:0] rq_beats,
    output wire                                rq_fill,
    output wire [         `LG_NUM_ENTRIES-1:0] entry_orphan,
    output wire [         `LG_NUM_ENTRIES-1:0] entry_nofill,
    input  wire                                ld_valid,
    input  wire [             `LG_ENTRY_W-1:0] ld_entry,
    input  wire                                ld_error,
    input  wire [                         1:0] ld_resp,
    output wire                                ld_ready,
    output wire                                wk_valid,
    input  wire                                wk_ready,
    output wire [            `LG_WAITER_W-1:0] wk_waiter,
    output wire [             `LG_ENTRY_W-1:0] wk_entry,
    output wire [             `LG_CHUNK_W-1:0] wk_chunk,
    output wire                                wk_error,
    output wire [                         1:0] wk_resp,
    input  wire                                dd_valid,
    input  wire [             `LG_ENTRY_W-1:0] dd_entry
);

    localparam N = `LG_NUM_ENTRIES;
    localparam NUM_USLOTS = `LG_NUM_USLOTS;
    localparam KEY_W = `LG_KEY_W;
    localparam BUCKET_W = 7;
    localparam NUM_BUCKETS = 128;
    localparam WAYS = 4;
    localparam REQ_W = `LG_JOB_W + `LG_TABLE_W + 1 + `LG_ROW_W + `LG_CHUNK_W + `LG_BEATS_W;
    localparam RQ_W = `LG_ENTRY_W + REQ_W + 1;
    localparam FILL_MAX_BEATS = 8;

    integer i;

    // Reset bring-up
    reg     init_done_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            init_done_reg <= 1'b0;
        end else begin
            init_done_reg <= 1'b1;
        end
    end

    // Stage registers
    reg                     s0_valid_reg;
    reg                     s0_update_reg;
    reg  [ `LG_USLOT_W-1:0] s0_uslot_reg;
    reg  [   `LG_JOB_W-1:0] s0_job_reg;
    reg  [`LG_WAITER_W-1:0] s0_waiter_reg;
    reg  [ `LG_TABLE_W-1:0] s0_table_reg;
    reg                     s0_gen_reg;
    reg  [   `LG_ROW_W-1:0] s0_row_reg;
    reg  [ `LG_BEATS_W-1:0] s0_beats_reg;

    reg                     s1_valid_reg;
    reg                     s1_update_reg;
    reg  [ `LG_USLOT_W-1:0] s1_uslot_reg;
    reg  [   `LG_JOB_W-1:0] s1_job_reg;
    reg  [`LG_WAITER_W-1:0] s1_waiter_reg;
    reg  [       KEY_W-1:0] s1_key_reg;
    reg  [    BUCKET_W-1:0] s1_bucket_reg;
    reg  [ `LG_BEATS_W-1:0] s1_beats_reg;
    reg  [  NUM_USLOTS-1:0] s1_match_reg;

    reg                     s2_valid_reg;
    reg                     s2_update_reg;
    reg  [ `LG_USLOT_W-1:0] s2_uslot_reg;
    reg  [   `LG_JOB_W-1:0] s2_job_reg;
    reg  [`LG_WAITER_W-1:0] s2_waiter_reg;
    reg  [       KEY_W-1:0] s2_key_reg;
    reg  [    BUCKET_W-1:0] s2_bucket_reg;
    reg  [ `LG_BEATS_W-1:0] s2_beats_reg;
    reg  [  NUM_USLOTS-1:0] s2_match_reg;

    reg                     s3_valid_reg;
    reg                     s3_update_reg;
    reg  [ `LG_USLOT_W-1:0] s3_uslot_reg;
    reg  [   `LG_JOB_W-1:0] s3_job_reg;
    reg  [`LG_WAITER_W-1:0] s3_waiter_reg;
    reg  [       KEY_W-1:0] s3_key_reg;
    reg  [    BUCKET_W-1:0] s3_bucket_reg;
    reg  [ `LG_BEATS_W-1:0] s3_beats_reg;
    reg  [  NUM_USLOTS-1:0] s3_match_reg;
    reg                     s3_merge_reg;
    reg                     s3_hashed_reg;
    reg  [             1:0] s3_way_reg;
    reg  [`LG_WAITER_W-1:0] s3_tail_reg;
    reg  [        WAYS-1:0] s3_take_ways_reg;

    // Key write history: the last committed list write
    reg                     hist_valid_reg;
    reg                     hist_key_reg_valid;
    reg  [    BUCKET_W-1:0] hist_bucket_reg;
    reg  [             1:0] hist_way_reg;
    reg  [       KEY_W-1:0] hist_key_reg;
    reg  [`LG_WAITER_W-1:0] hist_tail_reg;

    wire                    commit;

    wire                    adv3 = !s3_valid_reg || commit;
    wire                    adv2 = adv3;
    wire                    adv1 = adv3;
    wire                    adv0 = adv3;
    wire                    s0_accept = rst_n && init_done_reg && (!s0_valid_reg || adv0);

    assign ul_ready = s0_accept;
    assign lk_ready = s0_accept && !ul_valid;
    wire in_take = ul_valid && ul_ready;
    wire lk_take = lk_valid && lk_ready;

    // Take in T3 this cycle, forwarded into the hazard matches of T0 to T2
    wire take_now;
    wire [`LG_USLOT_W-1:0] take_slot = s3_uslot_reg;
    wire [KEY_W-1:0] take_key = s3_key_reg;

    // T0: key, bucket and hazard check
    wire [KEY_W-1:0] s0_key = {s0_table_reg, s0_gen_reg, s0_row_reg};
    wire [   BUCKET_W-1:0]  s0_bucket = s0_row_reg[6:0] ^ s0_row_reg[13:7] ^ s0_row_reg[20:14]
                                       ^ s0_row_reg[27:21] ^ {3'b000, s0_row_reg[31:28]}
                                       ^ {s0_table_reg, s0_gen_reg};
    reg [NUM_USLOTS-1:0] s0_match;
    reg [NUM_USLOTS-1:0] s1_match_fwd;
    reg [NUM_USLOTS-1:0] s2_match_fwd;
    reg [NUM_USLOTS-1:0] s3_match_fwd;
    always @(*) begin
        for (i = 0; i < NUM_USLOTS; i = i + 1) begin
            s0_match[i]     = (s0_key == haz_key[i*KEY_W+:KEY_W]);
            s1_match_fwd[i] = s1_match_reg[i];
            s2_match_fwd[i] = s2_match_reg[i];
            s3_match_fwd[i] = s3_match_reg[i];
            if (take_now && ({{(32 - `LG_USLOT_W) {1'b0}}, take_slot} == i)) begin
                s0_match[i]     = (s0_key == take_key);
                s1_match_fwd[i] = (s1_key_reg == take_key);
                s2_match_fwd[i] = (s2_key_reg == take_key);
            end
        end
    end

    // Bucket RAMs: four keys and four list tails per bucket
    wire [       WAYS*KEY_W-1:0] key_rd;
    wire [WAYS*`LG_WAITER_W-1:0] tail_rd;
    wire                         key_wr;
    wire [             WAYS-1:0] way_mask = 4'b0001 << s3_way_reg;
    wire                         tail_wr;

    lg_ram_1r1w #(
        .WIDTH (WAYS * KEY_W),
        .DEPTH (NUM_BUCKETS),
        .ADDR_W(BUCKET_W),
        .GROUPS(WAYS)
    ) u_key_ram (
        .clk    (clk),
        .wr_en  (key_wr),
        .wr_mask(way_mask),
        .wr_addr(s3_bucket_reg),
        .wr_data({WAYS{s3_key_reg}}),
        .rd_en  (s1_valid_reg && adv1),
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
        .wr_addr(s3_bucket_reg),
        .wr_data({WAYS{s3_waiter_reg}}),
        .rd_en  (s1_valid_reg && adv1),
        .rd_addr(s1_bucket_reg),
        .rd_data(tail_rd)
    );

    // Entry flops
    wire [N-1:0] e_live;
    wire [N-1:0] e_open;
    wire [N-1:0] e_nomerge;
    wire [N-1:0] e_hashed;
    wire [N-1:0] e_fetching;
    wire [N-1:0] e_failed;
    wire [N-1:0] e_waiting;
    wire [N-1:0] e_wait_foreign;
    wire [N-1:0] e_mark_now;
    wire [N-1:0] e_walk_pending;
    wire [N-1:0] e_wake_pending;
    wire [N-1:0] e_freeable;
    wire [N*10-1:0] e_count;
    wire [`LG_NUM_QUEUES-1:0] e_q_busy;

    wire alloc_valid;
    wire [`LG_ENTRY_W-1:0] alloc_entry;
    wire alloc_wait;
    reg [`LG_USLOT_W-1:0] alloc_wait_slot;
    wire alloc_fill;
    wire [`LG_ENTRY_W-1:0] s3_target;
    wire [N-1:0] take_mask;

    wire walk_start_valid;
    wire [`LG_ENTRY_W-1:0] walk_start_entry;
    wire walk_done_valid;
    wire [`LG_ENTRY_W-1:0] walk_done_entry;
    wire wake_take;
    wire free_valid;
    wire [`LG_ENTRY_W-1:0] free_entry;
    wire wake_next_valid;
    wire [`LG_ENTRY_W-1:0] wake_next_entry;

    // The hazard table is used a cycle late, so haz_valid never reaches T3's
    // commit. The slot taken in the last cycle is added, which makes the view
    // a superset of haz_valid. Releases are seen a cycle late as well, so a
    // lookup that waits on a slot released in its own cycle still sees it.
    reg [NUM_USLOTS-1:0] haz_seen_reg;
    reg [NUM_USLOTS-1:0] haz_older_reg;
    reg [NUM_USLOTS-1:0] haz_taken_reg;
    wire [NUM_USLOTS-1:0] haz_view = haz_seen_reg | haz_taken_reg;
    wire [NUM_USLOTS-1:0] haz_release = haz_older_reg & ~haz_seen_reg;

    // T2: compare the bucket with the write history and the entry flops,
    // forwarding this cycle's commit, landing and marks
    wire [KEY_W-1:0] s2_key = s2_key_reg;
    reg [WAYS-1:0] way_match;
    reg [WAYS-1:0] way_hit;
    reg [WAYS-1:0] way_free;
    reg [WAYS-1:0] way_key_same;
    reg [KEY_W-1:0] way_key[0:WAYS-1];
    reg [`LG_WAITER_W-1:0] way_tail[0:WAYS-1];
    reg [`LG_ENTRY_W-1:0] way_entry;
    reg fwd_alloc;
    reg fwd_live;
    reg fwd_hashed;
    reg fwd_open;
    reg fwd_nomerge;
    reg fwd_foreign;
    reg hit_found;
    reg [1:0] hit_way;
    reg free_way_found;
    reg [1:0] free_way;
    integer w;

    wire hist0_valid = commit && s3_hashed_reg;
    wire hist0_key_valid = commit && s3_hashed_reg && !s3_merge_reg;
    wire s3_key_same = (s3_key_reg == s2_key);

    always @(*) begin
        hit_found      = 1'b0;
        hit_way        = 2'd0;
        free_way_found = 1'b0;
        free_way       = 2'd0;
        for (w = 0; w < WAYS; w = w + 1) begin
            way_entry   = {s2_bucket_reg, w[1:0]};

            // Newest key and tail of the way. The key written by this
            // cycle's commit is compared ahead of it, and the commit only
            // selects the result.
            way_key[w]  = key_rd[w*KEY_W+:KEY_W];
            way_tail[w] = tail_rd[w*`LG_WAITER_W+:`LG_WAITER_W];
            if (hist_valid_reg && (hist_bucket_reg == s2_bucket_reg) && (hist_way_reg == w[1:0])) begin
                way_tail[w] = hist_tail_reg;
                if (hist_key_reg_valid) begin
                    way_key[w] = hist_key_reg;
                end
            end
            way_key_same[w] = (way_key[w] == s2_key);
            if (hist0_valid && (s3_bucket_reg == s2_bucket_reg) && (s3_way_reg == w[1:0])) begin
                way_tail[w] = s3_waiter_reg;
                if (hist0_key_valid) begin
                    way_key_same[w] = s3_key_same;
                end
            end

            // Entry flops with this cycle's events
            fwd_alloc = alloc_valid && (alloc_entry == way_entry);
            fwd_live = e_live[way_entry] || fwd_alloc;
            fwd_hashed = fwd_alloc ? s3_hashed_reg : e_hashed[way_entry];
            fwd_open = (fwd_alloc || e_open[way_entry]) && !(ld_valid && (ld_entry == way_entry));
            fwd_nomerge = (fwd_alloc ? s3_update_reg : e_nomerge[way_entry]) || e_mark_now[way_entry];

            // A WAIT_WRITE entry holds the waiters of one queue only, so that
            // an abort can walk it at once. A lookup of another queue
            // allocates an entry of its own.
            fwd_foreign = fwd_alloc ? (alloc_wait && (s3_job_reg[`LG_JOB_W-1:1] != s2_job_reg[`LG_JOB_W-1:1]))
                                    : e_wait_foreign[way_entry];

            way_match[w] = fwd_live && fwd_hashed && way_key_same[w];
            way_hit[w]   = way_match[w] && fwd_open && !fwd_nomerge && !fwd_foreign
                           && !(s2_update_reg && e_waiting[way_entry] && !fwd_alloc);
            way_free[w] = !fwd_live;
        end
        for (w = WAYS - 1; w >= 0; w = w - 1) begin
            if (way_hit[w]) begin
                hit_found = 1'b1;
                hit_way   = w[1:0];
            end
            if (way_free[w]) begin
                free_way_found = 1'b1;
                free_way       = w[1:0];
            end
        end
    end

    // T3: repeat the hazard check and commit, or stall for an entry, chunks
    // or room in the request FIFO
    wire [NUM_USLOTS-1:0] s3_hazards = s3_match_fwd & haz_view;
    wire                  s3_hazard = !s3_update_reg && (|s3_hazards);
    always @(*) begin
        alloc_wait_slot = {`LG_USLOT_W{1'b0}};
        for (i = NUM_USLOTS - 1; i >= 0; i = i - 1) begin
            if (s3_hazards[i]) begin
                alloc_wait_slot = i[`LG_USLOT_W-1:0];
            end
        end
    end

    // Free entry for an unhashed allocation. T3's own hashed target is left
    // out of the search, so that a pick never collides with the allocation of
    // its cycle, and a hashed allocation of a held pick drops it.
    wire unhashed_valid;
    wire [`LG_ENTRY_W-1:0] unhashed_entry;
    wire hashed_target = s3_valid_reg && s3_hashed_reg && !s3_merge_reg;
    wire [N-1:0] hashed_bit = hashed_target ? ({{(N - 1) {1'b0}}, 1'b1} << {s3_bucket_reg, s3_way_reg}) : {N{1'b0}};

    lg_track_pick u_unhashed_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (~e_live & ~hashed_bit),
        .take      (alloc_valid && !s3_hashed_reg),
        .drop_valid(alloc_valid && s3_hashed_reg),
        .drop_entry(alloc_entry),
        .pick_valid(unhashed_valid),
        .pick_entry(unhashed_entry)
    );

    wire [            5:0] s3_span = s3_beats_reg[6:1] + {5'b00000, s3_beats_reg[0]};
    wire [  `LG_CHUNK_W:0] free_chunks;
    wire [`LG_CHUNK_W-1:0] first_chunk;
    wire                   rq_fifo_ready;
    wire                   wake_push;

    wire                   need_alloc = s3_valid_reg && !s3_merge_reg;
    wire                   entry_ok = s3_hashed_reg || unhashed_valid;
    wire                   chunk_ok = ({{(`LG_CHUNK_W - 5) {1'b0}}, s3_span} <= free_chunks);
    wire                   fifo_ok = s3_hazard || (rq_fifo_ready && !wake_push);
    assign commit      = s3_valid_reg && (s3_merge_reg || (entry_ok && chunk_ok && fifo_ok));

    assign s3_target   = s3_hashed_reg ? {s3_bucket_reg, s3_way_reg} : unhashed_entry;
    assign alloc_valid = commit && need_alloc;
    assign alloc_entry = s3_target;
    assign alloc_wait  = s3_hazard;
    assign take_now    = commit && s3_update_reg;

    wire s3_cache_en = job_info[s3_job_reg*`LG_JI_W+`LG_JI_TBL_CACHE];
    assign alloc_fill = s3_hashed_reg && !s3_hazard && !s3_update_reg && s3_cache_en
                        && (s3_beats_reg <= FILL_MAX_BEATS[`LG_BEATS_W-1:0]);

    assign key_wr = alloc_valid && s3_hashed_reg;
    assign tail_wr = commit && s3_hashed_reg;

    // The take marks every live entry of the key found in the bucket
    genvar g;
    generate
        for (g = 0; g < N; g = g + 1) begin : g_take
            assign take_mask[g] = (g[`LG_ENTRY_W-1:2] == s3_bucket_reg) && s3_take_ways_reg[g%WAYS];
        end
    endgenerate

    // Pipeline registers
    always @(posedge clk) begin
        if (!rst_n) begin
            s0_valid_reg   <= 1'b0;
            s1_valid_reg   <= 1'b0;
            s2_valid_reg   <= 1'b0;
            s3_valid_reg   <= 1'b0;
            hist_valid_reg <= 1'b0;
        end else begin
            if (s0_accept) begin
                s0_valid_reg <= in_take || lk_take;
            end
            if (adv0) begin
                s1_valid_reg <= s0_valid_reg;
            end
            if (adv1) begin
                s2_valid_reg <= s1_valid_reg;
            end
            if (adv2) begin
                s3_valid_reg <= s2_valid_reg;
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
                s0_waiter_reg <= {1'b1, {(`LG_WAITER_W - 1 - `LG_USLOT_W) {1'b0}}, ul_slot};
                s0_table_reg  <= ul_table;
                s0_gen_reg    <= ul_gen_slot;
                s0_row_reg    <= ul_row;
                s0_beats_reg  <= ul_beats;
            end else begin
                s0_update_reg <= 1'b0;
                s0_uslot_reg  <= {`LG_USLOT_W{1'b0}};
                s0_job_reg    <= lk_job;
                s0_waiter_reg <= {1'b0, lk_lane, lk_bank, lk_slot};
                s0_table_reg  <= lk_table;
                s0_gen_reg    <= lk_gen_slot;
                s0_row_reg    <= lk_row;
                s0_beats_reg  <= lk_beats;
            end
        end

        if (adv0) begin
            s1_update_reg <= s0_update_reg;
            s1_uslot_reg  <= s0_uslot_reg;
            s1_job_reg    <= s0_job_reg;
            s1_waiter_reg <= s0_waiter_reg;
            s1_key_reg    <= s0_key;
            s1_bucket_reg <= s0_bucket;
            s1_beats_reg  <= s0_beats_reg;
            s1_match_reg  <= s0_match;
        end else begin
            s1_match_reg <= s1_match_fwd;
        end

        if (adv1) begin
            s2_update_reg <= s1_update_reg;
            s2_uslot_reg  <= s1_uslot_reg;
            s2_job_reg    <= s1_job_reg;
            s2_waiter_reg <= s1_waiter_reg;
            s2_key_reg    <= s1_key_reg;
            s2_bucket_reg <= s1_bucket_reg;
            s2_beats_reg  <= s1_beats_reg;
            s2_match_reg  <= s1_match_fwd;
        end else begin
            s2_match_reg <= s2_match_fwd;
        end

        if (adv2) begin
            s3_update_reg    <= s2_update_reg;
            s3_uslot_reg     <= s2_uslot_reg;
            s3_job_reg       <= s2_job_reg;
            s3_waiter_reg    <= s2_waiter_reg;
            s3_key_reg       <= s2_key_reg;
            s3_bucket_reg    <= s2_bucket_reg;
            s3_beats_reg     <= s2_beats_reg;
            s3_match_reg     <= s2_match_fwd;
            s3_merge_reg     <= hit_found;
            s3_hashed_reg    <= hit_found || free_way_found;
            s3_way_reg       <= hit_found ? hit_way : free_way;
            s3_tail_reg      <= way_tail[hit_way];
            s3_take_ways_reg <= way_match;
        end else begin
            s3_match_reg <= s3_match_fwd;
        end

        if (hist0_valid) begin
            hist_key_reg_valid <= hist0_key_valid;
            hist_bucket_reg    <= s3_bucket_reg;
            hist_way_reg       <= s3_way_reg;
            hist_key_reg       <= s3_key_reg;
            hist_tail_reg      <= s3_waiter_reg;
        end
    end

    wire [`LG_QUEUE_W-1:0] s3_queue = s3_job_reg[`LG_JOB_W-1:1];

    lg_track_entries u_entries (
        .clk             (clk),
        .rst_n           (rst_n),
        .alloc_valid     (alloc_valid),
        .alloc_entry     (alloc_entry),
        .alloc_wait      (alloc_wait),
        .alloc_hashed    (s3_hashed_reg),
        .alloc_update    (s3_update_reg),
        .alloc_fill      (alloc_fill),
        .alloc_wait_slot (alloc_wait_slot),
        .alloc_table     (s3_key_reg[KEY_W-1-:`LG_TABLE_W]),
        .alloc_gen_slot  (s3_key_reg[`LG_ROW_W]),
        .link_valid      (commit),
        .link_entry      (s3_target),
        .link_queue      (s3_queue),
        .take_valid      (take_now),
        .take_mask       (take_mask),
        .ld_valid        (ld_valid && init_done_reg),
        .ld_entry        (ld_entry),
        .ld_error        (ld_error),
        .walk_start_valid(walk_start_valid),
        .walk_start_entry(walk_start_entry),
        .walk_done_valid (walk_done_valid),
        .walk_done_entry (walk_done_entry),
        .dd_valid        (dd_valid),
        .dd_entry        (dd_entry),
        .wake_take_valid (wake_take),
        .wake_take_entry (wake_next_entry),
        .inv_valid       (inv_valid),
        .inv_table       (inv_table),
        .inv_slot_mask   (inv_slot_mask),
        .abort_valid     (abort_valid),
        .abort_mask      (abort_mask),
        .abort_active    (abort_active),
        .haz_release     (haz_release),
        .probe_queue     (s2_job_reg[`LG_JOB_W-1:1]),
        .live            (e_live),
        .open            (e_open),
        .nomerge         (e_nomerge),
        .hashed          (e_hashed),
        .fetching        (e_fetching),
        .failed          (e_failed),
        .waiting         (e_waiting),
        .wait_foreign    (e_wait_foreign),
        .mark_now        (e_mark_now),
        .walk_pending    (e_walk_pending),
        .wake_pending    (e_wake_pending),
        .freeable        (e_freeable),
        .count           (e_count),
        .entry_orphan    (entry_orphan),
        .entry_nofill    (entry_nofill),
        .q_busy          (e_q_busy),
        .free_valid      (free_valid),
        .free_entry      (free_entry)
    );

    // Landing chunks
    reg                    release_valid_reg;
    wire [`LG_CHUNK_W-1:0] release_chunk;

    lg_track_ring u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc_valid  (alloc_valid),
        .alloc_span   (s3_span),
        .alloc_chunk  (first_chunk),
        .free_chunks  (free_chunks),
        .release_valid(release_valid_reg),
        .release_chunk(release_chunk)
    );

    // Free one entry per cycle. Its run returns a cycle after the free. A
    // freeable entry stays freeable until it is freed.
    lg_track_pick u_free_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (e_freeable),
        .take      (free_valid),
        .drop_valid(1'b0),
        .drop_entry({`LG_ENTRY_W{1'b0}}),
        .pick_valid(free_valid),
        .pick_entry(free_entry)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            release_valid_reg <= 1'b0;
        end else begin
            release_valid_reg <= free_valid;
        end
    end

    lg_ram_1r1w #(
        .WIDTH (`LG_CHUNK_W),
        .DEPTH (N),
        .ADDR_W(`LG_ENTRY_W),
        .GROUPS(1)
    ) u_free_chunk_ram (
        .clk    (clk),
        .wr_en  (alloc_valid),
        .wr_mask(1'b1),
        .wr_addr(alloc_entry),
        .wr_data(first_chunk),
        .rd_en  (free_valid),
        .rd_addr(free_entry),
        .rd_data(release_chunk)
    );

    // Waiter lists and the walk
    wire walk_valid;
    lg_track_walk u_walk (
        .clk             (clk),
        .rst_n           (rst_n),
        .head_wr_valid   (alloc_valid),
        .head_wr_entry   (alloc_entry),
        .head_wr_waiter  (s3_waiter_reg),
        .head_wr_chunk   (first_chunk),
        .next_wr_valid   (commit && s3_merge_reg),
        .next_wr_from    (s3_tail_reg),
        .next_wr_waiter  (s3_waiter_reg),
        .ld_valid        (ld_valid && init_done_reg),
        .ld_entry        (ld_entry),
        .ld_resp         (ld_resp),
        .walk_pending    (e_walk_pending),
        .failed          (e_failed),
        .waiting         (e_waiting),
        .count           (e_count),
        .walk_start_valid(walk_start_valid),
        .walk_start_entry(walk_start_entry),
        .walk_done_valid (walk_done_valid),
        .walk_done_entry (walk_done_entry),
        .wk_valid        (walk_valid),
        .wk_ready        (wk_ready && rst_n),
        .wk_waiter       (wk_waiter),
        .wk_entry        (wk_entry),
        .wk_chunk        (wk_chunk),
        .wk_error        (wk_error),
        .wk_resp         (wk_resp)
    );

    // Fetch requests of woken WAIT_WRITE entries: pick one, read its request,
    // and push it ahead of T3, which waits that cycle. A woken entry stays
    // pending until it is taken.
    reg                    wake_valid_reg;
    reg  [`LG_ENTRY_W-1:0] wake_entry_reg;
    wire [      REQ_W-1:0] wake_req;

    lg_track_pick u_wake_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (e_wake_pending),
        .take      (wake_take),
        .drop_valid(1'b0),
        .drop_entry({`LG_ENTRY_W{1'b0}}),
        .pick_valid(wake_next_valid),
        .pick_entry(wake_next_entry)
    );

    assign wake_push = wake_valid_reg && rq_fifo_ready;
    assign wake_take = wake_next_valid && (!wake_valid_reg || wake_push);

    always @(posedge clk) begin
        if (!rst_n) begin
            wake_valid_reg <= 1'b0;
            wake_entry_reg <= {`LG_ENTRY_W{1'b0}};
        end else if (wake_take) begin
            wake_valid_reg <= 1'b1;
            wake_entry_reg <= wake_next_entry;
        end else if (wake_push) begin
            wake_valid_reg <= 1'b0;
        end
    end

    wire [REQ_W-1:0] s3_req = {s3_job_reg, s3_key_reg, first_chunk, s3_beats_reg};

    lg_ram_1r1w #(
        .WIDTH (REQ_W),
        .DEPTH (N),
        .ADDR_W(`LG_ENTRY_W),
        .GROUPS(1)
    ) u_req_ram (
        .clk    (clk),
        .wr_en  (alloc_valid),
        .wr_mask(1'b1),
        .wr_addr(alloc_entry),
        .wr_data(s3_req),
        .rd_en  (wake_take),
        .rd_addr(wake_next_entry),
        .rd_data(wake_req)
    );

    // Request FIFO to the cache or lg_fetch
    wire rq_fifo_valid;
    wire t3_push = alloc_valid && !s3_hazard;
    wire [RQ_W-1:0] rq_in = wake_push ? {wake_entry_reg, wake_req, 1'b0} : {alloc_entry, s3_req, alloc_fill};
    wire [RQ_W-1:0] rq_out;
    /* verilator lint_off UNUSEDSIGNAL */
    // Occupancy is not needed here
    wire [2:0] rq_count;
    /* verilator lint_on UNUSEDSIGNAL */

    lg_fifo #(
        .WIDTH (RQ_W),
        .DEPTH (4),
        .ADDR_W(2)
    ) u_rq_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(wake_push || t3_push),
        .s_ready(rq_fifo_ready),
        .s_data (rq_in),
        .m_valid(rq_fifo_valid),
        .m_ready(rq_ready),
        .m_data (rq_out),
        .count  (rq_count)
    );

    assign {rq_entry, rq_job, rq_table, rq_gen_slot, rq_row, rq_chunk, rq_beats, rq_fill} = rq_out;

    // Hazard take and the allocation-order watermark per update slot. The
    // take waits for every unlanded entry of its key in the bucket and for
    // every unlanded unhashed entry, whose keys are not at hand.
    reg [N-1:0] wm_reg[0:NUM_USLOTS-1];
    wire [N-1:0] ld_bit = (ld_valid && init_done_reg) ? ({{(N - 1) {1'b0}}, 1'b1} << ld_entry) : {N{1'b0}};
    wire [N-1:0] wm_snapshot = ((e_fetching & ~e_hashed) | (e_fetching & take_mask)) & ~ld_bit;
    reg [NUM_USLOTS-1:0] write_ok;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < NUM_USLOTS; i = i + 1) begin
                wm_reg[i] <= {N{1'b0}};
            end
        end else begin
            for (i = 0; i < NUM_USLOTS; i = i + 1) begin
                if (take_now && ({{(32 - `LG_USLOT_W) {1'b0}}, take_slot} == i)) begin
                    wm_reg[i] <= wm_snapshot;
                end else begin
                    wm_reg[i] <= wm_reg[i] & ~ld_bit;
                end
            end
        end
    end

    always @(*) begin
        for (i = 0; i < NUM_USLOTS; i = i + 1) begin
            write_ok[i] = ~|wm_reg[i];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            haz_seen_reg  <= {NUM_USLOTS{1'b0}};
            haz_older_reg <= {NUM_USLOTS{1'b0}};
            haz_taken_reg <= {NUM_USLOTS{1'b0}};
        end else begin
            haz_seen_reg <= haz_valid;
            haz_older_reg <= haz_seen_reg;
            haz_taken_reg <= take_now ? ({{(NUM_USLOTS - 1) {1'b0}}, 1'b1} << take_slot) : {NUM_USLOTS{1'b0}};
        end
    end

    assign haz_take_valid = rst_n && take_now;
    assign haz_take_slot  = take_slot;
    assign haz_take_key   = take_key;
    assign haz_write_ok   = write_ok;

    // Queues with lookups or entries in the tracker
    reg [`LG_NUM_QUEUES-1:0] pipe_busy;
    always @(*) begin
        pipe_busy = {`LG_NUM_QUEUES{1'b0}};
        if (s0_valid_reg) begin
            pipe_busy[s0_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
        if (s1_valid_reg) begin
            pipe_busy[s1_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
        if (s2_valid_reg) begin
            pipe_busy[s2_job_reg[`LG_JOB_W-1:1]] = 1'b1;
        end
        if (s3_valid_reg) begin
            pipe_busy[s3_queue] = 1'b1;
        end
    end

    // Handshakes stay low in reset
    assign rq_valid      = rst_n && rq_fifo_valid;
    assign wk_valid      = rst_n && walk_valid;

    assign track_q_busy  = e_q_busy | pipe_busy;
    assign trk_init_done = init_done_reg;
    assign ld_ready      = rst_n && init_done_reg;

endmodule
