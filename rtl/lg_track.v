`include "lg_defines.vh"

// Row tracker. Lookups pass the four-stage front (lg_track_front) and commit
// in T3, which merges them into an open entry or allocates one with its
// landing chunks, checking the hazard table of its own cycle. A landed entry
// is walked one waiter per cycle, and a merge into a landed entry sends its
// ready straight out beside the walk. An entry is freed once every waiter,
// linked or merged after landing, has been reported delivered or dropped.
module lg_track #(
    parameter BUCKET_W    = `LG_ENTRY_W - 2,
    parameter WAY_W       = 2,
    parameter ENTRY_W     = BUCKET_W + WAY_W,
    parameter NUM_ENTRIES = 1 << ENTRY_W,
    parameter NUM_WAITERS = `LG_NUM_LANES * 2 * `LG_WIN_SLOTS + `LG_NUM_USLOTS,
    parameter CHUNK_W     = `LG_CHUNK_W
) (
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
    input  wire                                haz_release_valid,
    input  wire [             `LG_USLOT_W-1:0] haz_release_slot,
    input  wire                                jctx_valid,
    input  wire [               `LG_JOB_W-1:0] jctx_job,
    input  wire                                jctx_cache,
    input  wire [            `LG_NUM_JOBS-1:0] job_valid,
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
    output wire [                 ENTRY_W-1:0] rq_entry,
    output wire [             `LG_TABLE_W-1:0] rq_table,
    output wire                                rq_gen_slot,
    output wire [               `LG_ROW_W-1:0] rq_row,
    output wire [                 CHUNK_W-1:0] rq_chunk,
    output wire [             `LG_BEATS_W-1:0] rq_beats,
    output wire                                rq_fill,
    output wire [             NUM_ENTRIES-1:0] entry_orphan,
    output wire [             NUM_ENTRIES-1:0] entry_nofill,
    input  wire                                ld_valid,
    input  wire [                 ENTRY_W-1:0] ld_entry,
    input  wire                                ld_error,
    input  wire [                         1:0] ld_resp,
    output wire                                ld_ready,
    output wire                                wk_valid,
    input  wire                                wk_ready,
    output wire [            `LG_WAITER_W-1:0] wk_waiter,
    output wire [                 ENTRY_W-1:0] wk_entry,
    output wire [                 CHUNK_W-1:0] wk_chunk,
    output wire                                wk_error,
    output wire [                         1:0] wk_resp,
    input  wire                                dd_valid,
    input  wire [                 ENTRY_W-1:0] dd_entry
);

    localparam N = NUM_ENTRIES;
    localparam WAYS = 1 << WAY_W;
    localparam NUM_USLOTS = `LG_NUM_USLOTS;
    localparam KEY_W = `LG_KEY_W;
    localparam COUNT_W = 10;
    localparam REQ_W = `LG_TABLE_W + 1 + `LG_ROW_W + CHUNK_W + `LG_BEATS_W;
    localparam RQ_W = ENTRY_W + REQ_W + 1;
    localparam DIRECT_W = `LG_WAITER_W + ENTRY_W + CHUNK_W;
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

    wire                      land_valid = ld_valid && init_done_reg;

    // T3 registers
    reg                       s3_valid_reg;
    reg                       s3_update_reg;
    reg  [   `LG_USLOT_W-1:0] s3_uslot_reg;
    reg  [   `LG_QUEUE_W-1:0] s3_queue_reg;
    reg                       s3_cache_reg;
    reg                       s3_stale_reg;
    reg  [  `LG_WAITER_W-1:0] s3_waiter_reg;
    reg  [         KEY_W-1:0] s3_key_reg;
    reg  [      BUCKET_W-1:0] s3_bucket_reg;
    reg  [   `LG_BEATS_W-1:0] s3_beats_reg;
    reg  [    NUM_USLOTS-1:0] s3_match_reg;
    reg                       s3_merge_reg;
    reg                       s3_direct_reg;
    reg                       s3_hashed_reg;
    reg  [         WAY_W-1:0] s3_way_reg;
    reg  [  `LG_WAITER_W-1:0] s3_tail_reg;
    reg  [       CHUNK_W-1:0] s3_chunk_reg;
    reg  [          WAYS-1:0] s3_take_ways_reg;

    wire                      commit;
    wire                      advance = !s3_valid_reg || commit;
    wire                      take_now;
    wire [   `LG_QUEUE_W-1:0] s3_queue = s3_queue_reg;
    wire [   `LG_USLOT_W-1:0] take_slot = s3_uslot_reg;

    // Entry flops
    wire [             N-1:0] e_live;
    wire [             N-1:0] e_open;
    wire [             N-1:0] e_nomerge;
    wire [             N-1:0] e_hashed;
    wire [             N-1:0] e_fetching;
    wire [             N-1:0] e_landed;
    wire [             N-1:0] e_failed;
    wire [             N-1:0] e_waiting;
    wire [             N-1:0] e_wait_foreign;
    wire [             N-1:0] e_mark_now;
    wire [             N-1:0] e_walk_pending;
    wire [             N-1:0] e_wake_pending;
    wire [             N-1:0] e_releasing;
    wire [             N-1:0] e_freeable;
    wire [     N*COUNT_W-1:0] e_count;
    wire [`LG_NUM_QUEUES-1:0] e_q_busy;

    wire                      alloc_valid;
    wire [       ENTRY_W-1:0] alloc_entry;
    wire                      alloc_wait;
    wire                      alloc_orphan;
    reg  [   `LG_USLOT_W-1:0] alloc_wait_slot;
    wire                      alloc_fill;
    wire [       ENTRY_W-1:0] s3_target;
    wire [             N-1:0] take_mask;

    wire                      walk_start_valid;
    wire [       ENTRY_W-1:0] walk_start_entry;
    wire                      walk_done_valid;
    wire [       ENTRY_W-1:0] walk_done_entry;
    wire                      wake_take;
    wire                      free_valid;
    wire [       ENTRY_W-1:0] free_entry;
    wire                      wake_next_valid;
    wire [       ENTRY_W-1:0] wake_next_entry;

    wire [         CHUNK_W:0] free_chunks;
    wire [       CHUNK_W-1:0] first_chunk;

    // Lookup front, T0 to T2
    wire                      s2_valid;
    wire                      s2_update;
    wire [   `LG_USLOT_W-1:0] s2_uslot;
    /* verilator lint_off UNUSEDSIGNAL */
    // Past T2 a lookup needs only its queue, not the job slot
    wire [     `LG_JOB_W-1:0] s2_job;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                      s2_cache;
    wire                      s2_stale;
    wire [  `LG_WAITER_W-1:0] s2_waiter;
    wire [         KEY_W-1:0] s2_key;
    wire [      BUCKET_W-1:0] s2_bucket;
    wire [   `LG_BEATS_W-1:0] s2_beats;
    wire [    NUM_USLOTS-1:0] s2_match;
    wire                      s2_merge;
    wire                      s2_direct;
    wire                      s2_hashed;
    wire [         WAY_W-1:0] s2_way;
    wire [  `LG_WAITER_W-1:0] s2_tail;
    wire [       CHUNK_W-1:0] s2_chunk;
    wire [          WAYS-1:0] s2_take_ways;
    wire [`LG_NUM_QUEUES-1:0] front_q_busy;

    // Cache enable of each job
    //
    // We read it as a lookup is taken and carry it down the front. Reading it
    // in T3 is not safe, because a lookup can reach T3 after its bag has ended
    // early and the job slot holds a new job.
    wire                      lk_cache;

    lg_job_ctx #(
        .WIDTH(1),
        .READS(1)
    ) u_job_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (jctx_cache),
        .rd_valid (lk_valid && lk_ready),
        .rd_job   (lk_job),
        .rd_data  (lk_cache)
    );

    lg_track_front #(
        .BUCKET_W   (BUCKET_W),
        .WAY_W      (WAY_W),
        .ENTRY_W    (ENTRY_W),
        .NUM_ENTRIES(NUM_ENTRIES),
        .CHUNK_W    (CHUNK_W)
    ) u_front (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init_done_reg),
        .advance       (advance),
        .lk_valid      (lk_valid),
        .lk_ready      (lk_ready),
        .lk_job        (lk_job),
        .lk_cache      (lk_cache),
        .lk_lane       (lk_lane),
        .lk_bank       (lk_bank),
        .lk_slot       (lk_slot),
        .lk_table      (lk_table),
        .lk_gen_slot   (lk_gen_slot),
        .lk_row        (lk_row),
        .lk_beats      (lk_beats),
        .ul_valid      (ul_valid),
        .ul_ready      (ul_ready),
        .ul_slot       (ul_slot),
        .ul_job        (ul_job),
        .ul_table      (ul_table),
        .ul_gen_slot   (ul_gen_slot),
        .ul_row        (ul_row),
        .ul_beats      (ul_beats),
        .inv_valid     (inv_valid),
        .inv_table     (inv_table),
        .inv_slot_mask (inv_slot_mask),
        .haz_key       (haz_key),
        .take_valid    (take_now),
        .take_slot     (take_slot),
        .commit        (commit && !s3_direct_reg),
        .t3_update     (s3_update_reg),
        .t3_hashed     (s3_hashed_reg),
        .t3_merge      (s3_merge_reg),
        .t3_queue      (s3_queue),
        .t3_key        (s3_key_reg),
        .t3_bucket     (s3_bucket_reg),
        .t3_way        (s3_way_reg),
        .t3_waiter     (s3_waiter_reg),
        .alloc_valid   (alloc_valid),
        .alloc_entry   (alloc_entry),
        .alloc_wait    (alloc_wait),
        .ring_head     (first_chunk),
        .e_live        (e_live),
        .e_open        (e_open),
        .e_nomerge     (e_nomerge),
        .e_hashed      (e_hashed),
        .e_waiting     (e_waiting),
        .e_wait_foreign(e_wait_foreign),
        .e_mark_now    (e_mark_now),
        .e_landed      (e_landed),
        .e_freeable    (e_freeable),
        .ld_valid      (land_valid),
        .ld_entry      (ld_entry),
        .ld_error      (ld_error),
        .s2_valid      (s2_valid),
        .s2_update     (s2_update),
        .s2_uslot      (s2_uslot),
        .s2_job        (s2_job),
        .s2_cache      (s2_cache),
        .s2_stale      (s2_stale),
        .s2_waiter     (s2_waiter),
        .s2_key        (s2_key),
        .s2_bucket     (s2_bucket),
        .s2_beats      (s2_beats),
        .s2_match      (s2_match),
        .s2_merge      (s2_merge),
        .s2_direct     (s2_direct),
        .s2_hashed     (s2_hashed),
        .s2_way        (s2_way),
        .s2_tail       (s2_tail),
        .s2_chunk      (s2_chunk),
        .s2_take_ways  (s2_take_ways),
        .front_q_busy  (front_q_busy)
    );

    // T3 hazard check on the table of this cycle. The match vector was formed
    // a stage early, so only the valid bits and this cycle's release reach the
    // commit. A take in this cycle is T3's own and never meets a gather here.
    wire [NUM_USLOTS-1:0] release_bits = haz_release_valid ? ({{(NUM_USLOTS - 1) {1'b0}}, 1'b1} << haz_release_slot)
                                                           : {NUM_USLOTS{1'b0}};
    wire [NUM_USLOTS-1:0] s3_hazards = s3_match_reg & haz_valid & ~release_bits;
    wire s3_hazard = !s3_update_reg && (|s3_hazards);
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
    wire [ENTRY_W-1:0] unhashed_entry;
    wire hashed_target = s3_valid_reg && s3_hashed_reg && !s3_merge_reg;
    wire [N-1:0] hashed_bit = hashed_target ? ({{(N - 1) {1'b0}}, 1'b1} << {s3_bucket_reg, s3_way_reg}) : {N{1'b0}};

    lg_track_pick #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W)
    ) u_unhashed_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (~e_live & ~hashed_bit),
        .take      (alloc_valid && !s3_hashed_reg),
        .drop_valid(alloc_valid && s3_hashed_reg),
        .drop_entry(alloc_entry),
        .pick_valid(unhashed_valid),
        .pick_entry(unhashed_entry)
    );

    // T3 commit. A merge into a landed entry needs room for its ready, and an
    // allocation needs an entry, its chunks and room for its request.
    wire [5:0] s3_span = s3_beats_reg[6:1] + {5'b00000, s3_beats_reg[0]};
    wire       rq_fifo_ready;
    wire       direct_ready;
    wire       wake_push;

    wire       need_alloc = s3_valid_reg && !s3_merge_reg;
    wire       entry_ok = s3_hashed_reg || unhashed_valid;
    wire       chunk_ok = ({{(CHUNK_W - 5) {1'b0}}, s3_span} <= free_chunks);
    wire       fifo_ok = s3_hazard || (rq_fifo_ready && !wake_push);
    wire       merge_ok = !s3_direct_reg || direct_ready;
    assign commit = s3_valid_reg && (s3_merge_reg ? merge_ok : (entry_ok && chunk_ok && fifo_ok));

    assign s3_target = s3_hashed_reg ? {s3_bucket_reg, s3_way_reg} : unhashed_entry;
    assign alloc_valid = commit && need_alloc;
    assign alloc_entry = s3_target;
    assign alloc_wait = s3_hazard;
    assign take_now = commit && s3_update_reg;

    // A lookup of an aborting queue that allocates becomes an orphan at once,
    // because the abort's own marking has already passed.
    assign alloc_orphan = abort_active[s3_queue];
    assign alloc_fill = s3_hashed_reg && !s3_hazard && !s3_update_reg && s3_cache_reg && !alloc_orphan
                        && (s3_beats_reg <= FILL_MAX_BEATS[`LG_BEATS_W-1:0]);

    // The take marks every live entry of the key found in the bucket
    genvar g;
    generate
        for (g = 0; g < N; g = g + 1) begin : g_take
            assign take_mask[g] = (g[ENTRY_W-1:WAY_W] == s3_bucket_reg) && s3_take_ways_reg[g%WAYS];
        end
    endgenerate

    // An invalidate that passes a stalled T3 marks its allocation, as the
    // front does for T0 to T2
    wire s3_inv = inv_valid && (s3_key_reg[KEY_W-1-:`LG_TABLE_W] == inv_table) && inv_slot_mask[s3_key_reg[`LG_ROW_W]];

    always @(posedge clk) begin
        if (!rst_n) begin
            s3_valid_reg <= 1'b0;
            s3_stale_reg <= 1'b0;
        end else if (advance) begin
            s3_valid_reg <= s2_valid;
            s3_stale_reg <= s2_stale;
        end else if (s3_inv) begin
            s3_stale_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            s3_update_reg    <= s2_update;
            s3_uslot_reg     <= s2_uslot;
            s3_queue_reg     <= s2_job[`LG_JOB_W-1:1];
            s3_cache_reg     <= s2_cache;
            s3_waiter_reg    <= s2_waiter;
            s3_key_reg       <= s2_key;
            s3_bucket_reg    <= s2_bucket;
            s3_beats_reg     <= s2_beats;
            s3_match_reg     <= s2_match;
            s3_merge_reg     <= s2_merge;
            s3_direct_reg    <= s2_direct;
            s3_hashed_reg    <= s2_hashed;
            s3_way_reg       <= s2_way;
            s3_tail_reg      <= s2_tail;
            s3_chunk_reg     <= s2_chunk;
            s3_take_ways_reg <= s2_take_ways;
        end
    end

    lg_track_entries #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W)
    ) u_entries (
        .clk             (clk),
        .rst_n           (rst_n),
        .alloc_valid     (alloc_valid),
        .alloc_entry     (alloc_entry),
        .alloc_wait      (alloc_wait),
        .alloc_orphan    (alloc_orphan),
        .alloc_hashed    (s3_hashed_reg),
        .alloc_update    (s3_update_reg),
        .alloc_fill      (alloc_fill),
        .alloc_stale     (s3_stale_reg),
        .alloc_wait_slot (alloc_wait_slot),
        .alloc_table     (s3_key_reg[KEY_W-1-:`LG_TABLE_W]),
        .alloc_gen_slot  (s3_key_reg[`LG_ROW_W]),
        .link_valid      (commit),
        .link_entry      (s3_target),
        .link_queue      (s3_queue),
        .take_valid      (take_now),
        .take_mask       (take_mask),
        .ld_valid        (land_valid),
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
        .haz_release     (release_bits),
        .probe_queue     (s2_job[`LG_JOB_W-1:1]),
        .live            (e_live),
        .open            (e_open),
        .nomerge         (e_nomerge),
        .hashed          (e_hashed),
        .fetching        (e_fetching),
        .landed          (e_landed),
        .failed          (e_failed),
        .waiting         (e_waiting),
        .wait_foreign    (e_wait_foreign),
        .mark_now        (e_mark_now),
        .walk_pending    (e_walk_pending),
        .wake_pending    (e_wake_pending),
        .releasing       (e_releasing),
        .freeable        (e_freeable),
        .count           (e_count),
        .entry_orphan    (entry_orphan),
        .entry_nofill    (entry_nofill),
        .q_busy          (e_q_busy),
        .free_valid      (free_valid),
        .free_entry      (free_entry)
    );

    // Landing chunks
    reg                release_valid_reg;
    wire [CHUNK_W-1:0] release_chunk;

    lg_track_ring #(
        .CHUNK_W(CHUNK_W)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc_valid  (alloc_valid),
        .alloc_span   (s3_span),
        .alloc_chunk  (first_chunk),
        .free_chunks  (free_chunks),
        .release_valid(release_valid_reg),
        .release_chunk(release_chunk)
    );

    // Free one entry per cycle. Its run returns a cycle after the free. The
    // entry that T3 merges into is kept out of the search, so a free decided
    // on a count of zero loses to the merge, and every other freeable entry
    // stays freeable until it is freed.
    wire [N-1:0] merge_bit = (s3_valid_reg && s3_merge_reg) ? ({{(N - 1) {1'b0}}, 1'b1} << {s3_bucket_reg, s3_way_reg})
                                                            : {N{1'b0}};

    lg_track_pick #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W)
    ) u_free_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (e_freeable & ~merge_bit),
        .take      (free_valid),
        .drop_valid(1'b0),
        .drop_entry({ENTRY_W{1'b0}}),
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
        .WIDTH (CHUNK_W),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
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

    // List length at landing, for the walk. Only linked waiters have been
    // counted by then, together with a link made in the landing cycle.
    wire [COUNT_W-1:0] ld_count = e_count[ld_entry*COUNT_W+:COUNT_W];
    wire link_at_landing = s3_valid_reg && s3_merge_reg && !s3_direct_reg && ({s3_bucket_reg, s3_way_reg} == ld_entry);
    wire [COUNT_W-1:0] list_length = (commit && link_at_landing) ? ld_count + 1'b1 : ld_count;

    // Waiter lists and the walk
    wire walk_valid;
    wire walk_ready;
    wire [`LG_WAITER_W-1:0] walk_waiter;
    wire [ENTRY_W-1:0] walk_entry;
    wire [CHUNK_W-1:0] walk_chunk;
    wire walk_error;
    wire [1:0] walk_resp;

    lg_track_walk #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W),
        .NUM_WAITERS(NUM_WAITERS),
        .CHUNK_W    (CHUNK_W)
    ) u_walk (
        .clk             (clk),
        .rst_n           (rst_n),
        .head_wr_valid   (alloc_valid),
        .head_wr_entry   (alloc_entry),
        .head_wr_waiter  (s3_waiter_reg),
        .head_wr_chunk   (first_chunk),
        .next_wr_valid   (commit && s3_merge_reg && !s3_direct_reg),
        .next_wr_from    (s3_tail_reg),
        .next_wr_waiter  (s3_waiter_reg),
        .ld_valid        (land_valid),
        .ld_entry        (ld_entry),
        .ld_resp         (ld_resp),
        .ld_length       (list_length),
        .walk_pending    (e_walk_pending),
        .failed          (e_failed),
        .waiting         (e_waiting),
        .count           (e_count),
        .walk_start_valid(walk_start_valid),
        .walk_start_entry(walk_start_entry),
        .walk_done_valid (walk_done_valid),
        .walk_done_entry (walk_done_entry),
        .wk_valid        (walk_valid),
        .wk_ready        (walk_ready),
        .wk_waiter       (walk_waiter),
        .wk_entry        (walk_entry),
        .wk_chunk        (walk_chunk),
        .wk_error        (walk_error),
        .wk_resp         (walk_resp)
    );

    // Readies of merges into landed entries wait here for the walk port
    wire                direct_valid;
    wire                direct_take;
    wire [DIRECT_W-1:0] direct_out;
    /* verilator lint_off UNUSEDSIGNAL */
    // Occupancy is not needed here
    wire [         2:0] direct_count;
    /* verilator lint_on UNUSEDSIGNAL */

    lg_fifo #(
        .WIDTH (DIRECT_W),
        .DEPTH (4),
        .ADDR_W(2)
    ) u_direct_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(commit && s3_merge_reg && s3_direct_reg),
        .s_ready(direct_ready),
        .s_data ({s3_waiter_reg, s3_target, s3_chunk_reg}),
        .m_valid(direct_valid),
        .m_ready(direct_take),
        .m_data (direct_out),
        .count  (direct_count)
    );

    // The walk and the merge readies take turns on wk_*
    reg  direct_turn_reg;
    wire pick_direct = direct_valid && (!walk_valid || direct_turn_reg);

    assign walk_ready  = rst_n && wk_ready && !pick_direct;
    assign direct_take = rst_n && wk_ready && pick_direct;

    always @(posedge clk) begin
        if (!rst_n) begin
            direct_turn_reg <= 1'b0;
        end else if (wk_ready && walk_valid && direct_valid) begin
            direct_turn_reg <= !pick_direct;
        end
    end

    assign wk_valid  = rst_n && (walk_valid || direct_valid);
    assign wk_waiter = pick_direct ? direct_out[DIRECT_W-1-:`LG_WAITER_W] : walk_waiter;
    assign wk_entry  = pick_direct ? direct_out[CHUNK_W+:ENTRY_W] : walk_entry;
    assign wk_chunk  = pick_direct ? direct_out[CHUNK_W-1:0] : walk_chunk;
    assign wk_error  = !pick_direct && walk_error;
    assign wk_resp   = pick_direct ? `LG_AXI_RESP_OKAY : walk_resp;

    // Fetch requests of woken WAIT_WRITE entries: pick one, read its request,
    // and push it ahead of T3, which waits that cycle. A woken entry stays
    // pending until it is taken.
    reg                wake_valid_reg;
    reg  [ENTRY_W-1:0] wake_entry_reg;
    wire [  REQ_W-1:0] wake_req;

    lg_track_pick #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W)
    ) u_wake_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (e_wake_pending),
        .take      (wake_take),
        .drop_valid(1'b0),
        .drop_entry({ENTRY_W{1'b0}}),
        .pick_valid(wake_next_valid),
        .pick_entry(wake_next_entry)
    );

    assign wake_push = wake_valid_reg && rq_fifo_ready;
    assign wake_take = wake_next_valid && (!wake_valid_reg || wake_push);

    always @(posedge clk) begin
        if (!rst_n) begin
            wake_valid_reg <= 1'b0;
            wake_entry_reg <= {ENTRY_W{1'b0}};
        end else if (wake_take) begin
            wake_valid_reg <= 1'b1;
            wake_entry_reg <= wake_next_entry;
        end else if (wake_push) begin
            wake_valid_reg <= 1'b0;
        end
    end

    wire [REQ_W-1:0] s3_req = {s3_key_reg, first_chunk, s3_beats_reg};

    lg_ram_1r1w #(
        .WIDTH (REQ_W),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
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

    assign {rq_entry, rq_table, rq_gen_slot, rq_row, rq_chunk, rq_beats, rq_fill} = rq_out;

    // Hazard take and the allocation-order watermark per update slot. The
    // take waits for every unlanded entry of its key in the bucket and for
    // every unlanded unhashed entry, whose keys are not at hand. A WAIT_WRITE
    // entry released in the cycle of the take counts as unlanded, because
    // its read starts after the take.
    reg [N-1:0] wm_reg[0:NUM_USLOTS-1];
    wire [N-1:0] ld_bit = land_valid ? ({{(N - 1) {1'b0}}, 1'b1} << ld_entry) : {N{1'b0}};
    wire [N-1:0] reading = e_fetching | e_releasing;
    wire [N-1:0] wm_snapshot = ((reading & ~e_hashed) | (reading & take_mask)) & ~ld_bit;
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

    assign haz_take_valid = rst_n && take_now;
    assign haz_take_slot  = take_slot;
    assign haz_take_key   = s3_key_reg;
    assign haz_write_ok   = write_ok;

    // Queues with a lookup in the pipeline or an orphan still being read
    wire [`LG_NUM_QUEUES-1:0] s3_busy = s3_valid_reg ? ({{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1} << s3_queue)
                                                     : {`LG_NUM_QUEUES{1'b0}};

    // Handshakes stay low in reset
    assign rq_valid      = rst_n && rq_fifo_valid;

    assign track_q_busy  = e_q_busy | front_q_busy | s3_busy;
    assign trk_init_done = init_done_reg;
    assign ld_ready      = rst_n && init_done_reg;

endmodule
