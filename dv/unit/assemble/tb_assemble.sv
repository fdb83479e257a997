`include "lg_defines.vh"

// lg_assemble unit testbench with behavioural models of lg_index, lg_track,
// the read ports, the cache and lg_convert. Row bytes come from a memory
// model, so every chunk is checked against the row as the specification
// lays it out.
module tb_assemble;

    // Test knobs
    string  test_name;
    int     seed;
    int     num_bags;
    int     rows_min;
    int     rows_max;
    int     issue_pct;
    int     ready_pct;
    int     ld_ready_pct;
    int     lat_max;
    int     cache_pct;
    int     merge_pct;
    int     bad_pct;
    int     update_pct;
    int     orphan_pct;
    int     busy_pct;
    int     busy_len;
    int     busy_turn_from;
    int     busy_turn_to;
    int     slow_pct;
    int     slow_lat;
    int     landed_merge_pct;
    int     cut_pct;
    int     reset_at;
    int     max_cycles;

    bit clk = 1'b0;
    bit rst_n = 1'b0;
    longint cycle = 0;
    int errors = 0;
    longint checks = 0;

    always #5 clk = ~clk;

    // DUT ports
    logic                                      abort_valid;
    logic [                `LG_NUM_QUEUES-1:0] abort_mask;
    wire  [                `LG_NUM_QUEUES-1:0] assemble_q_busy;
    logic                                      jctx_valid;
    logic [                     `LG_JOB_W-1:0] jctx_job;
    logic [                      `LG_XA_W-1:0] jctx_info;
    logic [                  `LG_NUM_JOBS-1:0] job_valid;
    logic [               `LG_NUM_ENTRIES-1:0] entry_orphan;
    logic [               `LG_NUM_ENTRIES-1:0] entry_nofill;
    logic                                      l0_valid;
    logic [                   `LG_ENTRY_W-1:0] l0_entry;
    logic [               `LG_LAND_ADDR_W-1:0] l0_addr;
    logic [                    `LG_DATA_W-1:0] l0_data;
    logic [                               1:0] l0_resp;
    logic [                   `LG_BEATS_W-1:0] l0_beats;
    logic                                      l1_valid;
    logic [                   `LG_ENTRY_W-1:0] l1_entry;
    logic [               `LG_LAND_ADDR_W-1:0] l1_addr;
    logic [                    `LG_DATA_W-1:0] l1_data;
    logic [                               1:0] l1_resp;
    logic [                   `LG_BEATS_W-1:0] l1_beats;
    logic                                      lc_valid;
    wire                                       lc_ready;
    logic [                   `LG_ENTRY_W-1:0] lc_entry;
    logic [               `LG_LAND_ADDR_W-1:0] lc_addr;
    logic                                      lc_pair;
    logic [                  2*`LG_DATA_W-1:0] lc_data;
    logic [                               1:0] lc_resp;
    logic [                   `LG_BEATS_W-1:0] lc_beats;
    logic                                      drop_valid;
    logic [                   `LG_ENTRY_W-1:0] drop_entry;
    logic [                   `LG_BEATS_W-1:0] drop_beats;
    logic [                   `LG_BEATS_W-1:0] drop_total;
    wire                                       ld_valid;
    wire  [                   `LG_ENTRY_W-1:0] ld_entry;
    wire                                       ld_error;
    wire  [                               1:0] ld_resp;
    logic                                      ld_ready;
    logic                                      ul_valid;
    logic                                      ul_ready;
    logic [                   `LG_USLOT_W-1:0] ul_slot;
    logic [                     `LG_JOB_W-1:0] ul_job;
    logic [                     `LG_ROW_W-1:0] ul_row;
    logic                                      wk_valid;
    wire                                       wk_ready;
    logic [                  `LG_WAITER_W-1:0] wk_waiter;
    logic [                   `LG_ENTRY_W-1:0] wk_entry;
    logic [                   `LG_CHUNK_W-1:0] wk_chunk;
    logic                                      wk_error;
    logic [                               1:0] wk_resp;
    wire                                       dd_valid;
    wire  [                   `LG_ENTRY_W-1:0] dd_entry;
    logic                                      win_valid;
    logic [                    `LG_LANE_W-1:0] win_lane;
    logic [                     `LG_WIN_W-1:0] win_slot;
    logic                                      win_end;
    logic [                              31:0] win_weight;
    logic [                               5:0] win_offset;
    logic [                  `LG_BAGLEN_W-1:0] win_count;
    logic [                      `LG_EC_W-1:0] win_cause;
    logic [                               1:0] win_resp;
    logic [                     `LG_POS_W-1:0] win_pos;
    logic                                      frm_valid;
    logic [                    `LG_LANE_W-1:0] frm_lane;
    logic [                     `LG_JOB_W-1:0] frm_job;
    logic [                     `LG_BAG_W-1:0] frm_bag;
    wire  [                 `LG_NUM_LANES-1:0] win_retire;
    wire  [                 `LG_NUM_LANES-1:0] lane_stop;
    logic                                      frm_bank;
    wire  [               2*`LG_NUM_LANES-1:0] lane_bank_idle;
    wire                                       dl_valid;
    logic                                      dl_ready;
    wire  [                    `LG_LANE_W-1:0] dl_lane;
    wire  [                     `LG_JOB_W-1:0] dl_job;
    wire                                       dl_update;
    wire  [                   `LG_USLOT_W-1:0] dl_uslot;
    wire  [                   `LG_GROUP_W-1:0] dl_group;
    wire                                       dl_half;
    wire  [                     `LG_LANES-1:0] dl_mask;
    wire                                       dl_first;
    wire                                       dl_last;
    wire  [                     `LG_FMT_W-1:0] dl_fmt;
    wire  [              `LG_CHUNK_DATA_W-1:0] dl_data;
    wire  [                              31:0] dl_weight;
    wire  [                              31:0] dl_scale;
    wire  [                              31:0] dl_bias;
    wire                                       dl_end;
    wire  [                  `LG_BAGLEN_W-1:0] dl_count;
    wire  [                      `LG_EC_W-1:0] dl_cause;
    wire  [                               1:0] dl_resp;
    wire  [                     `LG_POS_W-1:0] dl_pos;
    logic [`LG_NUM_LANES*`LG_NUM_GROUPS*2-1:0] acc_busy;
    logic [                `LG_NUM_USLOTS-1:0] uslot_ready;
    wire                                       l0_hold;
    wire                                       l1_hold;

    lg_assemble u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .assemble_q_busy(assemble_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_info),
        .job_valid      (job_valid),
        .entry_orphan   (entry_orphan),
        .entry_nofill   (entry_nofill),
        .l0_valid       (l0_valid),
        .l0_entry       (l0_entry),
        .l0_addr        (l0_addr),
        .l0_data        (l0_data),
        .l0_resp        (l0_resp),
        .l0_beats       (l0_beats),
        .l1_valid       (l1_valid),
        .l1_entry       (l1_entry),
        .l1_addr        (l1_addr),
        .l1_data        (l1_data),
        .l1_resp        (l1_resp),
        .l1_beats       (l1_beats),
        .lc_valid       (lc_valid),
        .lc_ready       (lc_ready),
        .lc_entry       (lc_entry),
        .lc_addr        (lc_addr),
        .lc_pair        (lc_pair),
        .lc_data        (lc_data),
        .lc_resp        (lc_resp),
        .lc_beats       (lc_beats),
        .drop_valid     (drop_valid),
        .drop_entry     (drop_entry),
        .drop_beats     (drop_beats),
        .drop_total     (drop_total),
        .ld_valid       (ld_valid),
        .ld_entry       (ld_entry),
        .ld_error       (ld_error),
        .ld_resp        (ld_resp),
        .ld_ready       (ld_ready),
        .ul_valid       (ul_valid),
        .ul_ready       (ul_ready),
        .ul_slot        (ul_slot),
        .ul_job         (ul_job),
        .ul_row         (ul_row),
        .wk_valid       (wk_valid),
        .wk_ready       (wk_ready),
        .wk_waiter      (wk_waiter),
        .wk_entry       (wk_entry),
        .wk_chunk       (wk_chunk),
        .wk_error       (wk_error),
        .wk_resp        (wk_resp),
        .dd_valid       (dd_valid),
        .dd_entry       (dd_entry),
        .win_valid      (win_valid),
        .win_lane       (win_lane),
        .win_slot       (win_slot),
        .win_end        (win_end),
        .win_weight     (win_weight),
        .win_offset     (win_offset),
        .win_count      (win_count),
        .win_cause      (win_cause),
        .win_resp       (win_resp),
        .win_pos        (win_pos),
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bag        (frm_bag),
        .frm_bank       (frm_bank),
        .win_retire     (win_retire),
        .lane_stop      (lane_stop),
        .lane_bank_idle (lane_bank_idle),
        .dl_valid       (dl_valid),
        .dl_ready       (dl_ready),
        .dl_lane        (dl_lane),
        .dl_job         (dl_job),
        .dl_update      (dl_update),
        .dl_uslot       (dl_uslot),
        .dl_group       (dl_group),
        .dl_half        (dl_half),
        .dl_mask        (dl_mask),
        .dl_first       (dl_first),
        .dl_last        (dl_last),
        .dl_fmt         (dl_fmt),
        .dl_data        (dl_data),
        .dl_weight      (dl_weight),
        .dl_scale       (dl_scale),
        .dl_bias        (dl_bias),
        .dl_end         (dl_end),
        .dl_count       (dl_count),
        .dl_cause       (dl_cause),
        .dl_resp        (dl_resp),
        .dl_pos         (dl_pos),
        .acc_busy       (acc_busy),
        .uslot_ready    (uslot_ready),
        .l0_hold        (l0_hold),
        .l1_hold        (l1_hold)
    );

    // Memory and row layout, from the specification
    function automatic longint unsigned mix64(longint unsigned x);
        x = x + 64'h9E3779B97F4A7C15;
        x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
        x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
        return x ^ (x >> 31);
    endfunction

    function automatic byte unsigned mem_byte(longint unsigned addr);
        longint unsigned word = mix64(addr >> 3);
        return word[8*addr[2:0]+:8];
    endfunction

    function automatic logic [511:0] mem_beat(longint unsigned beat_addr);
        logic [511:0] beat;
        for (int k = 0; k < 64; k++) beat[8*k+:8] = mem_byte(beat_addr + k);
        return beat;
    endfunction

    function automatic int elem_bits(int fmt);
        case (fmt)
            `LG_FMT_FP32: return 32;
            `LG_FMT_BF16, `LG_FMT_FP16: return 16;
            `LG_FMT_INT4: return 4;
            default: return 8;
        endcase
    endfunction

    function automatic int header_bytes(int fmt);
        return (fmt == `LG_FMT_INT8 || fmt == `LG_FMT_INT4) ? 8 : 0;
    endfunction

    function automatic int row_bytes(int fmt, int dim);
        return header_bytes(fmt) + dim * elem_bits(fmt) / 8;
    endfunction

    function automatic int chunk_elems(int fmt);
        return (fmt == `LG_FMT_FP32) ? 32 : 64;
    endfunction

    // Jobs
    typedef struct {
        int              fmt;
        int              dim;
        bit              relaxed;
        longint unsigned base;
        longint unsigned stride;
        int              rows;
    } job_t;

    job_t jobs[`LG_NUM_JOBS];

    function automatic longint unsigned row_addr(int job, int row);
        return jobs[job].base + longint'(row) * jobs[job].stride;
    endfunction

    function automatic int row_beats(int job, int row);
        longint unsigned a = row_addr(job, row);
        return (int'(a[5:0]) + row_bytes(jobs[job].fmt, jobs[job].dim) + 63) / 64;
    endfunction

    // Bags
    typedef struct {
        int job;
        int lane;
        int rows[$];
        int weights[$];
        int issued;
        bit end_sent;
        bit stopped;
        bit aborted;
        bit ended;
        int delivered[$];
        bit done_rows[int];
        longint framed_cycle;
        int cut;
        int cut_cause;
        int cut_resp;
    } bag_t;

    bag_t bags[$];
    int   next_bag = 0;
    int   bags_ended = 0;

    // Rows whose fetch fails, keyed by job and row
    int   bad_resp[longint];

    function automatic longint bad_key(int job, int row);
        return (longint'(job) << 40) | longint'(row);
    endfunction

    function automatic bit is_bad(int job, int row);
        return bad_resp.exists(bad_key(job, row));
    endfunction

    // Tracker model
    typedef struct {
        bit busy;
        int job;
        int row;
        int beats;
        int chunk;
        int chunks;
        int waiters[$];
        int walked;
        int dds;
        int sent;
        bit landed;
        bit bad;
        int resp;
        bit orphan;
        bit prefetch;
        int shadow;
    } entry_t;

    entry_t entries[`LG_NUM_ENTRIES];
    int     free_entries[$];
    bit     chunk_used[`LG_NUM_CHUNKS];
    int     ring_head = 0;
    int     open_key[string];
    int     landed_key[string];
    int     entries_live = 0;

    typedef struct {
        int entry;
        int beat;
        longint ready_at;
    } beat_t;

    beat_t  port_q[3][$];

    typedef struct {
        int waiter;
        int entry;
    } walk_t;

    walk_t  walk_q[$];

    // Lookups merged into a landed entry reach the walk a few cycles later,
    // as T3 sends them
    typedef struct {
        int     waiter;
        int     entry;
        longint at;
    } late_t;

    late_t  late_q[$];
    int     late_walks = 0;
    int     left_drops = 0;

    function automatic void add_waiter(int e, int waiter);
        entries[e].waiters.push_back(waiter);
        if (entries[e].landed) begin
            late_q.push_back('{waiter: waiter, entry: e, at: cycle + 1 + $urandom_range(3)});
            late_walks++;
        end
    endfunction

    // Update slots: each waits for one row, looked up with ul_* and linked
    // as waiter 1024 + slot
    typedef struct {
        bit     busy;
        int     job;
        int     row;
        int     entry;
        bit     walked;
        int     chunk;
        longint walked_cycle;
        longint ready_at;
    } uslot_t;

    uslot_t uslots[`LG_NUM_USLOTS];
    int     updates_issued = 0;
    int     update_rows = 0;
    int     update_fails = 0;
    longint update_wait_max = 0;
    int     update_rows_held = 0;

    function automatic string key_of(int job, int row);
        return $sformatf("%0d:%0d", job, row);
    endfunction

    function automatic bit chunks_free(int start, int n);
        for (int k = 0; k < n; k++) if (chunk_used[(start + k) % `LG_NUM_CHUNKS]) return 0;
        return 1;
    endfunction

    function automatic int random_latency();
        return (lat_max == 0) ? 0 : $urandom_range(lat_max, 1);
    endfunction

    // Queue every beat of a new entry on a source
    int force_src = -1;

    function automatic void schedule_beats(int e);
        int src = ($urandom_range(99) < cache_pct) ? 2 : $urandom_range(1);
        int split = $urandom_range(entries[e].beats);
        longint at = cycle + random_latency();
        // A few entries stand for rows that wait on an update's write
        if ($urandom_range(99) < slow_pct) at += slow_lat;
        // The young bag's rows land after the older lanes have begun
        if (test_name == "abort_young" && entries[e].job == YOUNG_JOB) at += YOUNG_LAT;
        if (force_src >= 0) src = force_src;
        for (int k = 0; k < entries[e].beats; k++) begin
            beat_t b;
            int s = src;
            // Rows may cross 4 KB, so one entry can arrive on both ports
            if (src != 2 && k >= split && force_src < 0) s = 1 - src;
            b.entry    = e;
            b.beat     = k;
            b.ready_at = at + (lat_max == 0 ? 0 : $urandom_range(3));
            port_q[s].push_back(b);
        end
    endfunction

    function automatic void init_entry(int e, int job, int row, int beats, int chunk, int chunks);
        entries[e].busy   = 1;
        entries[e].job    = job;
        entries[e].row    = row;
        entries[e].beats  = beats;
        entries[e].chunk  = chunk;
        entries[e].chunks = chunks;
        entries[e].waiters.delete();
        entries[e].walked = 0;
        entries[e].dds    = 0;
        entries[e].sent   = 0;
        entries[e].landed = 0;
        entries[e].bad    = 0;
        entries[e].resp   = 0;
        entries[e].orphan = 0;
        entries[e].prefetch = 0;
        entries[e].shadow = -1;
    endfunction

    // Returns the entry for a lookup, or -1 when the tracker must stall
    function automatic int lookup(int job, int row);
        string key = key_of(job, row);
        int    beats;
        int    n;
        int    e;
        if (landed_key.exists(key) && $urandom_range(99) < landed_merge_pct) return landed_key[key];
        if (open_key.exists(key) && (entries[open_key[key]].prefetch || $urandom_range(99) < merge_pct))
            return open_key[key];
        beats = row_beats(job, row);
        n = (beats + 1) / 2;
        if (free_entries.size() == 0) return -1;
        if (!chunks_free(ring_head, n)) return -1;
        e = free_entries.pop_front();
        init_entry(e, job, row, beats, ring_head, n);
        entries[e].bad = is_bad(job, row);
        if (entries[e].bad) entries[e].resp = bad_resp[bad_key(job, row)];
        for (int k = 0; k < n; k++) chunk_used[(ring_head + k) % `LG_NUM_CHUNKS] = 1;
        ring_head = (ring_head + n) % `LG_NUM_CHUNKS;
        open_key[key] = e;
        entries_live++;
        schedule_beats(e);
        return e;
    endfunction

    // An orphan shares the landing chunks of a live entry, so a written
    // orphan beat would corrupt that entry's row.
    function automatic void add_orphan(int victim);
        int e;
        if (free_entries.size() == 0) return;
        e = free_entries.pop_front();
        init_entry(e, entries[victim].job, entries[victim].row, entries[victim].beats, entries[victim].chunk, 0);
        entries[e].orphan = 1;
        entries[e].shadow = victim;
        entry_orphan[e] = 1'b1;
        entries_live++;
        schedule_beats(e);
    endfunction

    function automatic void free_entry(int e);
        string key = key_of(entries[e].job, entries[e].row);
        if (landed_key.exists(key) && landed_key[key] == e) landed_key.delete(key);
        for (int k = 0; k < entries[e].chunks; k++) chunk_used[(entries[e].chunk + k) % `LG_NUM_CHUNKS] = 0;
        if (entries[e].orphan) entry_orphan[e] = 1'b0;
        entries[e].busy = 0;
        entries_live--;
        free_entries.push_back(e);
    endfunction

    // Sampling at the clock edge
    bit s_l0;
    bit s_l1;
    int s_lc;
    bit s_ld;
    bit s_wk;
    bit s_dd;
    bit s_hold0 [0:2];
    bit s_hold1 [0:2];
    logic [`LG_NUM_LANES-1:0] s_retire;
    logic [`LG_NUM_LANES-1:0] s_stop;
    logic [2*`LG_NUM_LANES-1:0] s_idle;
    logic [`LG_NUM_QUEUES-1:0] s_q_busy;
    logic [`LG_ENTRY_W-1:0] s_ld_entry;
    bit s_ld_error;
    logic [1:0] s_ld_resp;
    logic [`LG_ENTRY_W-1:0] s_dd_entry;
    longint landed_beats = 0;

    always @(posedge clk) begin
        reset_cycles = rst_n ? 0 : reset_cycles + 1;
        if (reset_cycles > 1 && (dl_valid || ld_valid || dd_valid))
            fail("dl_valid, ld_valid or dd_valid high in reset");
        s_l0       = rst_n && l0_valid;
        s_l1       = rst_n && l1_valid;
        s_lc       = (rst_n && lc_valid && lc_ready) ? (lc_pair ? 2 : 1) : 0;
        s_ld       = rst_n && ld_valid && ld_ready;
        s_wk       = rst_n && wk_valid && wk_ready;
        s_dd       = rst_n && dd_valid;
        s_retire   = win_retire;
        s_stop     = lane_stop;
        s_idle     = lane_bank_idle;
        s_q_busy   = assemble_q_busy;
        s_ld_entry = ld_entry;
        s_ld_error = ld_error;
        s_ld_resp  = ld_resp;
        s_dd_entry = dd_entry;
        s_hold0[2] = s_hold0[1];
        s_hold0[1] = s_hold0[0];
        s_hold0[0] = l0_hold;
        s_hold1[2] = s_hold1[1];
        s_hold1[1] = s_hold1[0];
        s_hold1[0] = l1_hold;
        if (rst_n) check_busy();
        if (rst_n && dl_valid && dl_ready) check_chunk();
        if (rst_n) landed_beats += s_l0 + s_l1 + s_lc;
        if (rst_n && u_dut.u_land.u_fifo0.s_valid && !u_dut.u_land.u_fifo0.s_ready) fail("port 0 landing FIFO overflow");
        if (rst_n && u_dut.u_land.u_fifo1.s_valid && !u_dut.u_land.u_fifo1.s_ready) fail("port 1 landing FIFO overflow");
    end

    function automatic void fail(string msg);
        errors++;
        if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    // Convert model: checks every chunk and end. Rows of different lanes
    // may interleave chunk by chunk, rows of one lane never do.
    int     cur_bag[`LG_NUM_LANES];
    int     cur_ord[`LG_NUM_LANES];
    int     cur_chunk[`LG_NUM_LANES];
    longint last_use[int];
    longint chunks_seen = 0;
    longint bytes_seen = 0;
    longint first_dl = -1;
    longint last_dl = 0;
    longint window_chunks = 0;

    // Accumulator busy model. A chunk is chosen two pipeline advances before
    // it reaches dl_*, and its (lane, group, half) must not be flagged by
    // acc_busy in the cycle it is chosen.
    localparam ISSUE_ADVANCES = 2;
    longint busy_until[`LG_NUM_LANES*32];
    logic [`LG_NUM_LANES*32-1:0] adv_busy[$];
    bit     prev_adv = 0;
    longint busy_checked = 0;

    function automatic bit chunk_matches(int b, int ord, int c, bit verbose);
        int job = bags[b].job;
        int fmt = jobs[job].fmt;
        int dim = jobs[job].dim;
        int epc = chunk_elems(fmt);
        int elems = (dim - c * epc < epc) ? dim - c * epc : epc;
        int nbytes = elems * elem_bits(fmt) / 8;
        int nchunks = (dim + epc - 1) / epc;
        longint unsigned start = row_addr(job, bags[b].rows[ord]);
        longint unsigned data_at = start + header_bytes(fmt) + c * epc * elem_bits(fmt) / 8;
        logic [`LG_CHUNK_DATA_W-1:0] want;
        logic [`LG_LANES-1:0] mask;
        int group = (fmt == `LG_FMT_FP32) ? c / 2 : c;
        int half = (fmt == `LG_FMT_FP32) ? c % 2 : 0;
        bit ok = 1;
        want = '0;
        for (int k = 0; k < nbytes; k++) want[8*k+:8] = mem_byte(data_at + k);
        mask = '0;
        for (int k = 0; k < elems; k++) mask[k+32*half] = 1'b1;
        if (dl_data !== want) ok = 0;
        if (dl_mask !== mask) ok = 0;
        if (dl_group !== group[`LG_GROUP_W-1:0] || dl_half !== half[0]) ok = 0;
        if (dl_last !== (c == nchunks - 1)) ok = 0;
        if (dl_fmt !== fmt[`LG_FMT_W-1:0] || dl_job !== job[`LG_JOB_W-1:0]) ok = 0;
        if (dl_weight !== bags[b].weights[ord]) ok = 0;
        if (header_bytes(fmt) != 0) begin
            logic [31:0] scale;
            logic [31:0] bias;
            for (int k = 0; k < 4; k++) begin
                scale[8*k+:8] = mem_byte(start + k);
                bias[8*k+:8]  = mem_byte(start + 4 + k);
            end
            if (dl_scale !== scale || dl_bias !== bias) ok = 0;
        end
        if (!ok && verbose) begin
            fail($sformatf("chunk mismatch bag %0d row %0d chunk %0d: data %0b mask %0b group %0d/%0d half %0d/%0d last %0d fmt %0d weight %0b",
                           b, ord, c, dl_data === want, dl_mask === mask, dl_group, group, dl_half, half,
                           dl_last, dl_fmt, dl_weight === bags[b].weights[ord]));
        end
        return ok;
    endfunction

    function automatic int lane_bag(int lane);
        for (int b = bags.size() - 1; b >= 0; b--) begin
            if (bags[b].lane == lane && bags[b].framed_cycle >= 0) return b;
        end
        return -1;
    endfunction

    // An update row comes in the same chunks as a lane's row, with dl_update
    // and the slot; a failed row comes as one end transfer
    function automatic void check_update();
        int u = dl_uslot;
        int e = uslots[u].entry;
        int job = uslots[u].job;
        int fmt = jobs[job].fmt;
        int dim = jobs[job].dim;
        int epc = chunk_elems(fmt);
        int c = uslots[u].chunk;
        int nchunks = (dim + epc - 1) / epc;
        if (!uslots[u].busy || !uslots[u].walked) begin
            fail($sformatf("update delivery for slot %0d that waits for no walked row", u));
            return;
        end
        if (c == 0 && cycle - uslots[u].walked_cycle > update_wait_max) update_wait_max = cycle - uslots[u].walked_cycle;
        if (entries[e].bad) begin
            if (!dl_end || dl_cause !== `LG_EC_ROW_READ || dl_resp !== entries[e].resp[1:0])
                fail($sformatf("update slot %0d: failed row gave end %0d cause %0d resp %0d", u, dl_end, dl_cause, dl_resp));
            uslots[u].busy = 0;
            update_fails++;
            return;
        end
        if (dl_end) begin
            fail($sformatf("update slot %0d: end transfer for a good row", u));
            return;
        end
        // A chunk leaves two cycles after its issue, which must have seen the
        // slot's uslot_ready bit
        if (cycle < uslots[u].ready_at + 2)
            fail($sformatf("update slot %0d chunk %0d delivered at cycle %0d, its slot was ready only at %0d",
                           u, c, cycle, uslots[u].ready_at));
        if (c == 0 && uslots[u].ready_at > uslots[u].walked_cycle) update_rows_held++;
        begin
            int elems = (dim - c * epc < epc) ? dim - c * epc : epc;
            int nbytes = elems * elem_bits(fmt) / 8;
            longint unsigned data_at = row_addr(job, uslots[u].row) + c * epc * elem_bits(fmt) / 8;
            logic [`LG_CHUNK_DATA_W-1:0] want = '0;
            logic [`LG_LANES-1:0] mask = '0;
            int group = (fmt == `LG_FMT_FP32) ? c / 2 : c;
            int half = (fmt == `LG_FMT_FP32) ? c % 2 : 0;
            for (int k = 0; k < nbytes; k++) want[8*k+:8] = mem_byte(data_at + k);
            for (int k = 0; k < elems; k++) mask[k+32*half] = 1'b1;
            if (dl_data !== want || dl_mask !== mask || dl_group !== group[`LG_GROUP_W-1:0] || dl_half !== half[0]
                || dl_last !== (c == nchunks - 1) || dl_first !== (c == 0) || dl_fmt !== fmt[`LG_FMT_W-1:0]
                || dl_job !== job[`LG_JOB_W-1:0])
                fail($sformatf("update slot %0d chunk %0d of %0d (fmt %0d dim %0d): data %0b mask %0b group %0d/%0d half %0d/%0d last %0d first %0d",
                               u, c, nchunks, fmt, dim, dl_data === want, dl_mask === mask, dl_group, group, dl_half,
                               half, dl_last, dl_first));
        end
        chunks_seen++;
        if (c == nchunks - 1) begin
            uslots[u].busy = 0;
            update_rows++;
        end else begin
            uslots[u].chunk++;
        end
    endfunction

    function automatic void check_chunk();
        int b;
        int key;
        checks++;
        if (first_dl < 0) first_dl = cycle;
        last_dl = cycle;
        if (dl_update) begin
            check_update();
            return;
        end
        b = lane_bag(dl_lane);
        if (b < 0) begin
            fail($sformatf("delivery on lane %0d with no bag", dl_lane));
            return;
        end
        if (bags[b].ended) begin
            fail($sformatf("delivery for bag %0d after its end", b));
            return;
        end
        if (dl_end) begin
            check_end(b);
            return;
        end
        chunks_seen++;
        bytes_seen += 128;
        key = dl_lane * 64 + dl_group * 2 + dl_half;
        if (last_use.exists(key) && cycle - last_use[key] < 4) begin
            fail($sformatf("lane %0d group %0d half %0d delivered %0d cycles after its last chunk",
                           dl_lane, dl_group, dl_half, cycle - last_use[key]));
        end
        last_use[key] = cycle;
        if (test_name == "busyrate" && cycle >= busy_turn_from + 100 && cycle < busy_turn_to) window_chunks++;
        if (cur_bag[dl_lane] < 0) begin
            // A new row: STRICT takes the oldest undelivered row, RELAXED any
            int job = bags[b].job;
            int found = -1;
            for (int ord = 0; ord < bags[b].issued; ord++) begin
                if (bags[b].done_rows.exists(ord)) continue;
                if (is_bad(job, bags[b].rows[ord])) begin
                    if (!jobs[job].relaxed) break;
                    continue;
                end
                if (chunk_matches(b, ord, 0, 0)) begin
                    found = ord;
                    break;
                end
                if (!jobs[job].relaxed) break;
            end
            if (found < 0) begin
                fail($sformatf("lane %0d bag %0d: chunk matches no expected row (first undelivered in order)", dl_lane, b));
                void'(chunk_matches(b, bags[b].done_rows.size(), 0, 1));
                return;
            end
            if (dl_first !== (bags[b].delivered.size() == 0)) fail($sformatf("bag %0d first flag wrong", b));
            cur_bag[dl_lane]   = b;
            cur_ord[dl_lane]   = found;
            cur_chunk[dl_lane] = 0;
        end else begin
            if (b != cur_bag[dl_lane]) begin
                fail($sformatf("lane %0d: chunk of bag %0d while a row of bag %0d is open", dl_lane, b, cur_bag[dl_lane]));
                return;
            end
            if (dl_first !== (bags[b].delivered.size() == 0)) fail($sformatf("bag %0d first flag wrong", b));
            void'(chunk_matches(b, cur_ord[dl_lane], cur_chunk[dl_lane], 1));
        end
        if (dl_last) begin
            bags[b].done_rows[cur_ord[dl_lane]] = 1;
            bags[b].delivered.push_back(cur_ord[dl_lane]);
            cur_bag[dl_lane] = -1;
        end else begin
            cur_chunk[dl_lane]++;
        end
    endfunction

    // A chunk newly on dl_* was chosen in the advance cycle before the last one
    function automatic void check_busy();
        bit adv = !dl_valid || dl_ready;
        if (dl_valid && prev_adv && !dl_end && !dl_update && adv_busy.size() >= ISSUE_ADVANCES) begin
            int key = dl_lane * 32 + dl_group * 2 + dl_half;
            logic [`LG_NUM_LANES*32-1:0] seen = adv_busy[adv_busy.size()-ISSUE_ADVANCES];
            busy_checked++;
            if (seen[key]) begin
                fail($sformatf("lane %0d group %0d half %0d chunk chosen while acc_busy flagged it",
                               dl_lane, dl_group, dl_half));
            end
        end
        if (adv) begin
            adv_busy.push_back(acc_busy);
            if (adv_busy.size() > 4) void'(adv_busy.pop_front());
        end
        prev_adv = adv;
    endfunction

    function automatic void check_end(int b);
        int job = bags[b].job;
        int first_bad = -1;
        bit any_bad = 0;
        if (cur_bag[dl_lane] >= 0) fail("end in the middle of a row");
        for (int ord = 0; ord < bags[b].issued; ord++) begin
            if (is_bad(job, bags[b].rows[ord])) begin
                any_bad = 1;
                if (first_bad < 0) first_bad = ord;
            end
        end
        bags[b].ended = 1;
        bags_ended++;
        if (bags[b].aborted) begin
            return;
        end
        if (bags[b].cut >= 0) begin
            check_cut_end(b, any_bad, first_bad);
            return;
        end
        if (!any_bad) begin
            if (dl_cause !== `LG_EC_NONE || dl_count !== bags[b].rows.size())
                fail($sformatf("bag %0d end: cause %0d count %0d, expected 0 and %0d", b, dl_cause, dl_count, bags[b].rows.size()));
            if (bags[b].delivered.size() != bags[b].rows.size())
                fail($sformatf("bag %0d ended after %0d of %0d rows", b, bags[b].delivered.size(), bags[b].rows.size()));
        end else if (!jobs[job].relaxed) begin
            if (dl_cause !== `LG_EC_ROW_READ || dl_pos !== first_bad || dl_resp !== bad_resp[bad_key(job, bags[b].rows[first_bad])])
                fail($sformatf("bag %0d error end: cause %0d pos %0d resp %0d, expected ROW_READ pos %0d", b, dl_cause, dl_pos, dl_resp, first_bad));
            if (bags[b].delivered.size() != first_bad)
                fail($sformatf("bag %0d: %0d rows before the error, expected %0d", b, bags[b].delivered.size(), first_bad));
        end else begin
            int ord = int'(dl_pos);
            if (dl_cause !== `LG_EC_ROW_READ || ord >= bags[b].issued || !is_bad(job, bags[b].rows[ord])
                || dl_resp !== bad_resp[bad_key(job, bags[b].rows[ord])])
                fail($sformatf("bag %0d relaxed error end: cause %0d pos %0d", b, dl_cause, dl_pos));
        end
    endfunction

    // A bag that lg_index ended with an error. A STRICT bag reports the first
    // failure in index order after every earlier row; a RELAXED one reports
    // lg_index's cause or any failed row, with any subset of its rows.
    int cut_ends = 0;
    int cut_ends_short = 0;

    function automatic void check_cut_end(int b, bit any_bad, int first_bad);
        int job = bags[b].job;
        bit index_end = dl_cause === bags[b].cut_cause[`LG_EC_W-1:0];
        if (index_end && (dl_pos !== bags[b].cut || dl_resp !== bags[b].cut_resp[1:0] || dl_count !== bags[b].rows.size()))
            fail($sformatf("bag %0d index error end: pos %0d resp %0d count %0d, expected %0d, %0d and %0d", b, dl_pos,
                           dl_resp, dl_count, bags[b].cut, bags[b].cut_resp, bags[b].rows.size()));
        if (!jobs[job].relaxed) begin
            if (any_bad) begin
                if (dl_cause !== `LG_EC_ROW_READ || dl_pos !== first_bad
                    || dl_resp !== bad_resp[bad_key(job, bags[b].rows[first_bad])])
                    fail($sformatf("bag %0d error end: cause %0d pos %0d, expected ROW_READ pos %0d", b, dl_cause, dl_pos, first_bad));
                if (bags[b].delivered.size() != first_bad)
                    fail($sformatf("bag %0d: %0d rows before the error, expected %0d", b, bags[b].delivered.size(), first_bad));
            end else begin
                if (!index_end) fail($sformatf("bag %0d end cause %0d, expected %0d", b, dl_cause, bags[b].cut_cause));
                if (bags[b].delivered.size() != bags[b].issued)
                    fail($sformatf("bag %0d: %0d rows before its index error, expected %0d", b, bags[b].delivered.size(),
                                   bags[b].issued));
            end
        end else if (!index_end) begin
            int ord = int'(dl_pos);
            if (dl_cause !== `LG_EC_ROW_READ || ord >= bags[b].issued || !is_bad(job, bags[b].rows[ord])
                || dl_resp !== bad_resp[bad_key(job, bags[b].rows[ord])])
                fail($sformatf("bag %0d relaxed error end: cause %0d pos %0d", b, dl_cause, dl_pos));
        end
        cut_ends++;
        if (jobs[job].relaxed && bags[b].delivered.size() < bags[b].issued) cut_ends_short++;
    endfunction

    // Index model
    int  lane_bag_id [`LG_NUM_LANES];
    int  lane_open   [`LG_NUM_LANES];
    int  lane_slot   [`LG_NUM_LANES];
    longint lane_last_win[`LG_NUM_LANES];
    int  issue_turn = 0;

    function automatic bit bag_finished_issuing(int b);
        return bags[b].end_sent || bags[b].stopped || bags[b].aborted;
    endfunction

    // An update slot looks up a row of an FP32, BF16 or FP16 job, sometimes
    // one that is already in flight so that it merges with the lanes' waiters
    task automatic issue_update();
        int free_slot = -1;
        int candidates[$];
        int job;
        int row;
        int e;
        for (int u = 0; u < `LG_NUM_USLOTS; u++) if (!uslots[u].busy && free_slot < 0) free_slot = u;
        if (free_slot < 0) return;
        for (int j = 0; j < `LG_NUM_JOBS; j++)
            if (jobs[j].dim > 0 && jobs[j].fmt <= `LG_FMT_FP16) candidates.push_back(j);
        if (candidates.size() == 0) return;
        job = candidates[$urandom_range(candidates.size() - 1)];
        row = $urandom_range(jobs[job].rows / 64);
        if ($urandom_range(1) == 0) begin
            foreach (bags[b]) begin
                if (bags[b].job == job && bags[b].lane >= 0 && !bags[b].ended && bags[b].issued > 0) begin
                    row = bags[b].rows[$urandom_range(bags[b].issued - 1)];
                    break;
                end
            end
        end
        // Rows past the bags' range may fail, so no bag's expectation changes
        if (test_name == "update" && $urandom_range(4) == 0) begin
            row = jobs[job].rows / 64 + 1 + $urandom_range(jobs[job].rows / 64);
            if (!is_bad(job, row) && !open_key.exists(key_of(job, row)))
                bad_resp[bad_key(job, row)] = $urandom_range(1) ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_DECERR;
        end
        e = lookup(job, row);
        if (e < 0) return;
        add_waiter(e, 1024 + free_slot);
        uslots[free_slot] = '{busy: 1, job: job, row: row, entry: e, walked: 0, chunk: 0, walked_cycle: 0,
                              ready_at: 0};
        // In the update test half of the slots get their step late, often
        // after the row has been walked
        if (test_name == "update" && $urandom_range(1) == 0) uslots[free_slot].ready_at = cycle + $urandom_range(1, 400);
        updates_issued++;
        ul_valid = 1'b1;
        ul_slot  = free_slot[`LG_USLOT_W-1:0];
        ul_job   = job[`LG_JOB_W-1:0];
        ul_row   = row;
    endtask

    // Drive at the falling edge
    typedef struct {
        longint at;
        int     mask;
    } abort_t;

    localparam ABORT_BOUND = 400;

    // abort_young: the young bag of queue 7 and the bound on its drain. Each
    // item of an aborted lane (ready, failed or end slot, or a row in
    // delivery) takes at most three cycles from the selection to its drop,
    // and the lane waits at most for one transfer of its item in the output
    // register.
    localparam YOUNG_JOB = 14;
    localparam YOUNG_LAT = 300;
    localparam YOUNG_WAIT = 450;
    int     young_bag = -1;
    longint young_end_at = -1;
    int     young_items = 0;
    longint young_abort_at = -1;
    longint young_bound = 0;
    longint young_clear = -1;
    longint young_dl_wait = 0;
    longint young_out_wait = 0;

    abort_t abort_plan[$];
    bit     walk_hold = 0;

    function automatic bit walk_held(int waiter);
        int lane = waiter / 128;
        int picked;
        if (waiter >= 1024) return 0;
        if (early_end_picked(picked) && picked == lane) return 0;
        return u_dut.u_window.lane_end_valid_reg[lane] && u_dut.u_window.lane_relaxed_reg[lane]
               && !u_dut.u_window.lane_drop_reg[lane] && u_dut.u_window.lane_end_cause_reg[lane] != `LG_EC_NONE
               && (waiter / 64) % 2 == lane_bank[lane];
    endfunction
    int     early_lane;
    int     same_cycle_aborts = 0;
    longint queue_abort_at[`LG_NUM_QUEUES];
    longint abort_clear_max = 0;
    bit     lane_bank[`LG_NUM_LANES];
    int updates_walked = 0;
    int dds_total = 0;
    int walked_total = 0;

    task automatic drive();
        // Landing beats taken at the last edge
        if (s_l0) port_q[0].pop_front();
        if (s_l1) port_q[1].pop_front();
        repeat (s_lc) port_q[2].pop_front();

        // Landed events
        if (s_ld) begin
            int e = s_ld_entry;
            if (!entries[e].busy || entries[e].landed) fail($sformatf("landed for idle entry %0d", e));
            else if (entries[e].sent != entries[e].beats)
                fail($sformatf("entry %0d landed after %0d of %0d beats", e, entries[e].sent, entries[e].beats));
            else if (s_ld_error !== entries[e].bad || (entries[e].bad && s_ld_resp !== entries[e].resp[1:0]))
                fail($sformatf("entry %0d landed with error %0d resp %0d, expected %0d", e, s_ld_error, s_ld_resp, entries[e].bad));
            entries[e].landed = 1;
            if (!entries[e].orphan) begin
                string key = key_of(entries[e].job, entries[e].row);
                if (open_key.exists(key) && open_key[key] == e) open_key.delete(key);
                if (!entries[e].bad && entries[e].waiters.size() > 0) landed_key[key] = e;
                foreach (entries[e].waiters[w]) walk_q.push_back('{waiter: entries[e].waiters[w], entry: e});
                // A fetch started ahead of its lookup may find no waiter
                if (entries[e].waiters.size() == 0) free_entry(e);
            end else begin
                free_entry(e);
            end
        end

        // Walk taken
        if (s_wk) begin
            walk_t w = walk_q.pop_front();
            entries[w.entry].walked++;
            walked_total++;
            if (w.waiter < 1024) begin
                if ((w.waiter / 64) % 2 != lane_bank[w.waiter / 128]) left_drops++;
            end else begin
                updates_walked++;
                uslots[w.waiter - 1024].walked = 1;
                uslots[w.waiter - 1024].walked_cycle = cycle;
            end
        end

        // Releases
        if (s_dd) begin
            int e = s_dd_entry;
            dds_total++;
            if (!entries[e].busy) fail($sformatf("release of idle entry %0d", e));
            else begin
                entries[e].dds++;
                if (entries[e].dds > entries[e].walked) fail($sformatf("entry %0d released more often than walked", e));
                if (entries[e].dds == entries[e].waiters.size() && entries[e].walked == entries[e].waiters.size())
                    free_entry(e);
            end
        end

        // Late walks that are due
        while (late_q.size() > 0 && late_q[0].at <= cycle) begin
            late_t t = late_q.pop_front();
            walk_q.push_back('{waiter: t.waiter, entry: t.entry});
        end

        // Aborted queues must let go within the bound, whatever their lanes
        // still wait for
        for (int q = 0; q < `LG_NUM_QUEUES; q++) begin
            if (queue_abort_at[q] >= 0 && s_q_busy[q]) begin
                if (cycle - queue_abort_at[q] > abort_clear_max) abort_clear_max = cycle - queue_abort_at[q];
                if (cycle - queue_abort_at[q] == ABORT_BOUND)
                    fail($sformatf("queue %0d still busy %0d cycles after its abort", q, ABORT_BOUND));
            end
        end

        // Drain of the young bag's lane after its abort. Its item in the
        // output register, if any, leaves only with dl_ready.
        if (young_abort_at >= 0 && young_clear < 0 && cycle > young_abort_at) begin
            if (!s_q_busy[YOUNG_JOB >> 1]) young_clear = cycle;
            else if (dl_valid && !dl_ready && !dl_update && dl_lane == bags[young_bag].lane) young_out_wait++;
            if (dl_valid && dl_ready && (dl_update || dl_lane != bags[young_bag].lane)) young_dl_wait++;
        end

        // Window retire and stop. A lane is free for its next bag once its
        // bag is over and the bank it would move to is idle.
        for (int l = 0; l < `LG_NUM_LANES; l++) begin
            if (s_retire[l]) lane_open[l]--;
            if (lane_open[l] < 0) fail($sformatf("lane %0d retired more slots than were opened", l));
            if (lane_bag_id[l] >= 0) begin
                int b = lane_bag_id[l];
                if (s_stop[l] && cycle > bags[b].framed_cycle + 1 && !bags[b].stopped) bags[b].stopped = 1;
                if (bag_finished_issuing(b) && s_idle[2*l+1-lane_bank[l]] && cycle > lane_last_win[l] + 1) begin
                    // Lane done: every slot back
                    if (!bags[b].ended && !bags[b].stopped && !bags[b].aborted)
                        fail($sformatf("lane %0d idle before bag %0d ended", l, b));
                    if (bags[b].stopped && !bags[b].ended && !bags[b].aborted)
                        fail($sformatf("bag %0d stopped without an error end", b));
                    // A bag that ended early retires no more slots
                    if (bags[b].stopped || bags[b].aborted || bags[b].cut >= 0) lane_open[l] = 0;
                    lane_bag_id[l] = -1;
                end
            end
        end

        // Defaults
        frm_valid   = 1'b0;
        win_valid   = 1'b0;
        abort_valid = 1'b0;

        // Early end picked this cycle: abort its queue in the same cycle
        if (early_end_picked(early_lane) && test_name == "early_end_abort" && same_cycle_aborts < 3
            && $urandom_range(2) == 0 && !(abort_plan.size() > 0 && abort_plan[0].at == cycle)) begin
            int q = u_dut.u_window.lane_job_reg[early_lane] >> 1;
            if (queue_abort_at[q] < 0) begin
                abort_plan.push_front('{at: cycle, mask: 1 << q});
                same_cycle_aborts++;
            end
        end

        // The young bag is aborted once its rows have landed and been walked,
        // while older lanes stream their rows
        if (test_name == "abort_young" && young_bag >= 0 && young_end_at >= 0 && young_abort_at < 0
            && cycle == young_end_at + YOUNG_WAIT && !bags[young_bag].ended) begin
            int l = bags[young_bag].lane;
            young_items = 0;
            for (int s = 0; s < `LG_WIN_SLOTS; s++) begin
                int st = u_dut.u_window.slot_state[3*(l*`LG_WIN_SLOTS+s)+:3];
                if (st == 2 || st == 3 || st == 4 || st == 5) young_items++;
            end
            abort_plan.push_front('{at: cycle, mask: 1 << (YOUNG_JOB >> 1)});
            young_abort_at = cycle;
            young_bound = 3 * young_items + 6;
        end

        // Aborts, possibly of several queues at once
        if (abort_plan.size() > 0 && abort_plan[0].at == cycle) begin
            abort_t a = abort_plan.pop_front();
            abort_valid = 1'b1;
            abort_mask  = a.mask[`LG_NUM_QUEUES-1:0];
            for (int q = 0; q < `LG_NUM_QUEUES; q++) if (a.mask[q]) queue_abort_at[q] = cycle;
            for (int l = 0; l < `LG_NUM_LANES; l++) begin
                if (lane_bag_id[l] >= 0 && a.mask[bags[lane_bag_id[l]].job >> 1])
                    bags[lane_bag_id[l]].aborted = 1;
            end
        end

        // Bags of an aborted queue are never framed
        while (next_bag < bags.size() && queue_abort_at[bags[next_bag].job >> 1] >= 0) begin
            bags[next_bag].aborted = 1;
            next_bag++;
        end

        // Frame one lane or issue one slot
        if (!abort_valid) begin
            bit done = 0;
            for (int k = 0; k < `LG_NUM_LANES && !done; k++) begin
                int l = (issue_turn + k) % `LG_NUM_LANES;
                if (lane_bag_id[l] < 0) begin
                    if (next_bag < bags.size() && s_idle[2*l+1-lane_bank[l]]) begin
                        int b = next_bag++;
                        // An aborted bag's row may be cut in delivery
                        if (cur_bag[l] >= 0) begin
                            if (!bags[cur_bag[l]].aborted)
                                fail($sformatf("lane %0d framed with a row of bag %0d open", l, cur_bag[l]));
                            cur_bag[l] = -1;
                        end
                        lane_bank[l] = !lane_bank[l];
                        lane_open[l] = 0;
                        frm_bank     = lane_bank[l];
                        lane_last_win[l] = cycle;
                        bags[b].lane         = l;
                        bags[b].framed_cycle = cycle;
                        lane_bag_id[l]       = b;
                        frm_valid = 1'b1;
                        frm_lane  = l[`LG_LANE_W-1:0];
                        frm_job   = bags[b].job[`LG_JOB_W-1:0];
                        frm_bag   = b;
                        done      = 1;
                    end
                end else begin
                    int b = lane_bag_id[l];
                    if (bag_finished_issuing(b) || cycle <= bags[b].framed_cycle) continue;
                    if (lane_open[l] >= `LG_WIN_SLOTS) continue;
                    if ($urandom_range(99) >= issue_pct) continue;
                    if (bags[b].issued < bags[b].rows.size() && bags[b].issued != bags[b].cut) begin
                        int ord = bags[b].issued;
                        int e = lookup(bags[b].job, bags[b].rows[ord]);
                        int s = lane_slot[l];
                        int w = l * 128 + lane_bank[l] * 64 + s;
                        if (e < 0) continue;
                        add_waiter(e, w);
                        win_valid  = 1'b1;
                        win_lane   = l[`LG_LANE_W-1:0];
                        win_slot   = s[`LG_WIN_W-1:0];
                        win_end    = 1'b0;
                        win_weight = bags[b].weights[ord];
                        win_offset = row_addr(bags[b].job, bags[b].rows[ord]) & 63;
                        bags[b].issued++;
                        if ($urandom_range(99) < orphan_pct && !entries[e].landed) add_orphan(e);
                    end else begin
                        win_valid = 1'b1;
                        win_lane  = l[`LG_LANE_W-1:0];
                        win_slot  = lane_slot[l][`LG_WIN_W-1:0];
                        win_end   = 1'b1;
                        win_count = bags[b].rows.size();
                        win_cause = `LG_EC_NONE;
                        win_resp  = 2'd0;
                        win_pos   = 0;
                        if (bags[b].cut >= 0) begin
                            win_cause = bags[b].cut_cause[`LG_EC_W-1:0];
                            win_resp  = bags[b].cut_resp[1:0];
                            win_pos   = bags[b].cut;
                        end
                        bags[b].end_sent = 1;
                        if (b == young_bag) young_end_at = cycle;
                    end
                    lane_open[l]++;
                    lane_last_win[l] = cycle;
                    lane_slot[l] = (lane_slot[l] + 1) % `LG_WIN_SLOTS;
                    done = 1;
                end
            end
            issue_turn = (issue_turn + 1) % `LG_NUM_LANES;
        end

        // Update lookups while bags still run
        ul_valid = 1'b0;
        ul_ready = 1'b1;
        if (!abort_valid && (next_bag < bags.size() || !bags_done()) && $urandom_range(99) < update_pct)
            issue_update();

        // Orphan beats at the head of a port queue are sometimes dropped, as
        // lg_fetch does with the bursts of an orphan it has not issued
        drop_valid = 1'b0;
        for (int p = 0; p < 2; p++) begin
            if (!drop_valid && port_q[p].size() > 0 && entries[port_q[p][0].entry].orphan
                && !entries[port_q[p][0].entry].bad && $urandom_range(1)) begin
                int e = port_q[p][0].entry;
                int n = 0;
                while (port_q[p].size() > 0 && port_q[p][0].entry == e) begin
                    void'(port_q[p].pop_front());
                    n++;
                end
                drop_valid = 1'b1;
                drop_entry = e;
                drop_beats = n;
                drop_total = entries[e].beats;
            end
        end

        // Landing sources
        l0_valid = 1'b0;
        l1_valid = 1'b0;
        lc_valid = 1'b0;
        if (port_q[0].size() > 0 && port_q[0][0].ready_at <= cycle && !s_hold0[1]) begin
            drive_beat(0);
        end
        if (port_q[1].size() > 0 && port_q[1][0].ready_at <= cycle && !s_hold1[1]) begin
            drive_beat(1);
        end
        if (port_q[2].size() > 0 && port_q[2][0].ready_at <= cycle) begin
            drive_beat(2);
        end

        // Walk a waiter of a lane whose early end is picked in the same cycle,
        // so that its slot turns ready as the lane begins to drop
        if (early_end_picked(early_lane) && test_name.substr(0, 8) == "early_end" && u_dut.u_window.drop_room_reg) begin
            foreach (walk_q[k]) begin
                int w = walk_q[k].waiter;
                if (w < 1024 && w / 128 == early_lane && (w / 64) % 2 == lane_bank[early_lane]) begin
                    walk_t pick = walk_q[k];
                    walk_q.delete(k);
                    walk_q.push_front(pick);
                    break;
                end
            end
        end

        // Lane waiters wait while their lane's early end is due, so that
        // they are walked in its cycle or after it
        if (test_name.substr(0, 8) == "early_end") begin
            int k = 0;
            while (k < walk_q.size() && walk_held(walk_q[k].waiter)) k++;
            if (k > 0 && k < walk_q.size()) begin
                walk_t pick = walk_q[k];
                walk_q.delete(k);
                walk_q.push_front(pick);
            end
            walk_hold = k == walk_q.size();
        end

        // Walk
        wk_valid = walk_q.size() > 0 && !walk_hold;
        if (wk_valid) begin
            int e = walk_q[0].entry;
            wk_waiter = walk_q[0].waiter;
            wk_entry  = e;
            wk_chunk  = entries[e].chunk;
            wk_error  = entries[e].bad;
            wk_resp   = entries[e].resp;
        end

        // Back-pressure and accumulator busy
        dl_ready = ($urandom_range(99) < ready_pct);
        ld_ready = ($urandom_range(99) < ld_ready_pct);
        drive_busy();
    endtask

    // Random holds on (lane, group, half) keys, mostly low groups because
    // most rows are short, and for busyrate every key of one lane at a time,
    // a new lane every 64 cycles
    task automatic drive_busy();
        if ($urandom_range(99) < busy_pct) begin
            int lane = $urandom_range(`LG_NUM_LANES - 1);
            int group = ($urandom_range(3) != 0) ? $urandom_range(3) : $urandom_range(`LG_NUM_GROUPS - 1);
            int key = lane * 32 + group * 2 + $urandom_range(1);
            busy_until[key] = cycle + $urandom_range(busy_len, 1);
        end
        for (int k = 0; k < `LG_NUM_LANES * 32; k++) begin
            bit busy = cycle < busy_until[k];
            if (cycle >= busy_turn_from && cycle < busy_turn_to && k / 32 == ((cycle - busy_turn_from) / 64) % 8)
                busy = 1;
            acc_busy[k] = busy;
        end
        for (int u = 0; u < `LG_NUM_USLOTS; u++) uslot_ready[u] = !uslots[u].busy || cycle >= uslots[u].ready_at;
    endtask

    // A beat counts as sent once the DUT takes it
    task automatic drive_beat(int s);
        beat_t b = port_q[s][0];
        int e = b.entry;
        longint unsigned start = row_addr(entries[e].job, entries[e].row) & ~64'd63;
        logic [511:0] data = mem_beat(start + 64 * b.beat);
        logic [1:0] resp = 2'd0;
        logic [`LG_LAND_ADDR_W-1:0] addr = (entries[e].chunk * 2 + b.beat) % `LG_LAND_BEATS;
        if (entries[e].orphan) data = ~data;
        if (entries[e].bad && b.beat == entries[e].beats - 1) resp = entries[e].resp[1:0];
        case (s)
            0: begin
                l0_valid = 1'b1;
                l0_entry = e;
                l0_addr  = addr;
                l0_data  = data;
                l0_resp  = resp;
                l0_beats = entries[e].beats;
            end
            1: begin
                l1_valid = 1'b1;
                l1_entry = e;
                l1_addr  = addr;
                l1_data  = data;
                l1_resp  = resp;
                l1_beats = entries[e].beats;
            end
            default: begin
                // The cache sends the next beat of the entry with this one
                // when it is queued behind it, as lg_cache does for a pair
                bit pair = port_q[2].size() > 1 && port_q[2][1].entry == e && port_q[2][1].beat == b.beat + 1
                           && port_q[2][1].ready_at <= cycle && resp == 2'd0
                           && !(entries[e].bad && b.beat + 1 == entries[e].beats - 1) && $urandom_range(3) != 0;
                logic [511:0] second = mem_beat(start + 64 * (b.beat + 1));
                if (entries[e].orphan) second = ~second;
                lc_valid = 1'b1;
                lc_entry = e;
                lc_addr  = addr;
                lc_pair  = pair;
                lc_data  = {pair ? second : 512'd0, data};
                lc_resp  = resp;
                lc_beats = entries[e].beats;
            end
        endcase
    endtask

    // Beats are counted when the edge takes them
    always @(posedge clk) begin
        if (rst_n) begin
            if (l0_valid) entries[l0_entry].sent++;
            if (l1_valid) entries[l1_entry].sent++;
            if (lc_valid && lc_ready) entries[lc_entry].sent += lc_pair ? 2 : 1;
            if (drop_valid) begin
                entries[drop_entry].sent += drop_beats;
                beats_dropped += drop_beats;
            end
        end
    end

    // Early end of a RELAXED bag, seen on the window's selection
    function automatic bit early_end_picked(output int lane);
        lane = int'(u_dut.u_window.lane_pick);
        return rst_n && u_dut.u_window.sel_fire && u_dut.u_window.cand_kind_reg[lane] == 2'd1
               && u_dut.u_window.lane_relaxed_reg[lane] && u_dut.u_window.lane_end_cause_reg[lane] != `LG_EC_NONE;
    endfunction

    // Corners of the early end, counted at the edge
    typedef enum int {
        CV_EARLY,
        CV_READY,
        CV_OPEN,
        CV_WALK_SAME,
        CV_ERROR_SAME,
        CV_ABORT_SAME,
        CV_IN_DELIVERY,
        CV_DROPPED_READY,
        CV_DROPPED_WALK,
        CV_REFRAME_OPEN,
        CV_NUM
    } cover_t;

    string cover_name[CV_NUM] = '{"early ends", "with ready rows", "with unwalked rows", "walk in the same cycle",
                                  "failed walk in the same cycle", "abort in the same cycle",
                                  "end marker while a row is in delivery", "ready rows dropped",
                                  "later walks dropped", "framed again with unwalked rows"};
    int cover_count[CV_NUM];
    bit [`LG_NUM_LANES-1:0] early_dropping = '0;
    wire [`LG_NUM_LANES-1:0] cov_ready;
    wire [`LG_NUM_LANES-1:0] cov_unwalked;
    wire [`LG_NUM_LANES-1:0] cov_abort;
    wire [`LG_NUM_LANES-1:0] cov_row_busy;

    for (genvar l = 0; l < `LG_NUM_LANES; l++) begin : g_cover
        assign cov_ready[l]    = |u_dut.u_window.g_lane[l].ready_vec;
        assign cov_unwalked[l] = u_dut.u_window.g_lane[l].walk_count_reg[u_dut.u_window.lane_bank_reg[l]] != 0;
        assign cov_abort[l]    = u_dut.u_window.g_lane[l].abort_hit;
        assign cov_row_busy[l] = u_dut.u_deliver.ctx_valid_reg[l] && u_dut.u_deliver.ctx_row_reg[l];
    end

    always @(posedge clk) begin
        int lane;
        int wk_lane;
        if (!rst_n) begin
            early_dropping = '0;
        end else begin
            wk_lane = int'(u_dut.u_window.wk_lane);
            if (win_valid && win_end && win_cause != `LG_EC_NONE && cov_row_busy[win_lane]) cover_count[CV_IN_DELIVERY]++;
            if (u_dut.u_window.wk_drop && early_dropping[wk_lane]
                && u_dut.u_window.wk_bank == u_dut.u_window.lane_bank_reg[wk_lane])
                cover_count[CV_DROPPED_WALK]++;
            lane = int'(u_dut.u_window.lane_pick);
            if (u_dut.u_window.sel_fire && early_dropping[lane] && u_dut.u_window.cand_kind_reg[lane] == 2'd3
                && u_dut.u_window.cand_pending_reg[lane])
                cover_count[CV_DROPPED_READY]++;
            if (early_end_picked(lane)) begin
                cover_count[CV_EARLY]++;
                if (cov_ready[lane]) cover_count[CV_READY]++;
                if (cov_unwalked[lane]) cover_count[CV_OPEN]++;
                if (cov_abort[lane]) cover_count[CV_ABORT_SAME]++;
                if (u_dut.u_window.wk_slot_take && wk_lane == lane) begin
                    cover_count[CV_WALK_SAME]++;
                    if (wk_error) cover_count[CV_ERROR_SAME]++;
                end
                early_dropping[lane] = 1'b1;
            end
            if (frm_valid) begin
                if (early_dropping[frm_lane] && cov_unwalked[frm_lane]) cover_count[CV_REFRAME_OPEN]++;
                early_dropping[frm_lane] = 1'b0;
            end
        end
    end

    // Corners that an early-end test must reach, or it fails
    function automatic void check_cover();
        bit need[CV_NUM];
        if (test_name.substr(0, 8) != "early_end") return;
        foreach (need[c]) need[c] = 1;
        need[CV_ERROR_SAME] = 0;
        // Aborts end most bags of the abort test before their rows are ready
        if (test_name == "early_end_abort") begin
            need[CV_READY]         = 0;
            need[CV_WALK_SAME]     = 0;
            need[CV_DROPPED_READY] = 0;
            need[CV_IN_DELIVERY]   = 0;
        end else begin
            need[CV_ABORT_SAME] = 0;
        end
        for (int c = 0; c < CV_NUM; c++) begin
            $display("early end: %0d %s", cover_count[c], cover_name[c]);
            if (need[c] && cover_count[c] == 0) fail($sformatf("early-end corner never reached: %s", cover_name[c]));
        end
        $display("early end: %0d bags ended by an index error, %0d RELAXED ones before all their rows", cut_ends,
                 cut_ends_short);
        if (cut_ends_short == 0) fail("no RELAXED bag ended before all its rows");
    endfunction

    // Scenarios
    // Job contexts, written after reset as lg_queue admits the jobs
    logic [`LG_XA_W-1:0] ctx_info[`LG_NUM_JOBS];
    logic [`LG_NUM_JOBS-1:0] ctx_set;

    function automatic void set_job(int j, int fmt, int dim, bit relaxed, longint unsigned base, longint unsigned stride);
        jobs[j] = '{fmt: fmt, dim: dim, relaxed: relaxed, base: base, stride: stride, rows: 1 << 20};
        ctx_info[j] = '0;
        ctx_info[j][`LG_XA_RELAXED] = relaxed;
        ctx_info[j][`LG_XA_TBL_FMT+:`LG_FMT_W] = fmt;
        ctx_info[j][`LG_XA_TBL_DIM+:`LG_DIM_W] = dim;
        ctx_info[j][`LG_XA_BASE_LO+:6] = base[5:0];
        ctx_info[j][`LG_XA_STRIDE_LO+:6] = stride[5:0];
        ctx_set[j] = 1'b1;
    endfunction

    // The valid bit rises on the edge that writes the context. The job table
    // is lg_queue's, so the jobs stay admitted across this unit's own reset.
    always @(posedge clk) begin
        if (jctx_valid) job_valid[jctx_job] <= 1'b1;
    end

    task automatic admit_jobs();
        for (int j = 0; j < `LG_NUM_JOBS; j++) begin
            if (!ctx_set[j]) continue;
            @(negedge clk);
            jctx_valid = 1'b1;
            jctx_job   = j[`LG_JOB_W-1:0];
            jctx_info  = ctx_info[j];
        end
        @(negedge clk);
        jctx_valid = 1'b0;
    endtask

    function automatic int pick_dim(int fmt);
        int choices[] = '{4, 8, 28, 32, 60, 64, 100, 128, 132, 256, 500, 1024};
        int dim = choices[$urandom_range(choices.size() - 1)];
        return dim;
    endfunction

    function automatic void add_bag(int job, int n);
        bag_t b;
        b.job = job;
        b.lane = -1;
        b.issued = 0;
        b.end_sent = 0;
        b.stopped = 0;
        b.aborted = 0;
        b.ended = 0;
        b.framed_cycle = -1;
        b.cut = -1;
        b.cut_cause = `LG_EC_NONE;
        b.cut_resp = 0;
        if (cut_pct > 0 && $urandom_range(99) < cut_pct) begin
            b.cut = $urandom_range(n);
            b.cut_cause = $urandom_range(1) ? `LG_EC_OOB : `LG_EC_INDEX_READ;
            b.cut_resp = (b.cut_cause == `LG_EC_OOB) ? 0 : ($urandom_range(1) ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_DECERR);
        end
        for (int k = 0; k < n; k++) begin
            int row = $urandom_range(jobs[job].rows / 64);
            // Some rows are hot, so lookups meet entries that have landed
            if (landed_merge_pct > 0 && $urandom_range(2) == 0) row = $urandom_range(15);
            // Rows in one bag are distinct, so a chunk names its row
            while (1) begin
                bit dup = 0;
                foreach (b.rows[m]) if (b.rows[m] == row) dup = 1;
                if (!dup) break;
                row = (landed_merge_pct > 0 && $urandom_range(2) == 0) ? $urandom_range(15) : $urandom_range(jobs[job].rows / 64);
            end
            b.rows.push_back(row);
            b.weights.push_back($urandom);
            if ($urandom_range(999) < bad_pct && !is_bad(job, row)) begin
                bad_resp[bad_key(job, row)] = $urandom_range(1) ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_DECERR;
            end
        end
        bags.push_back(b);
    endfunction

    function automatic void setup();
        int njobs;
        // Defaults
        num_bags     = 60;
        rows_min     = 0;
        rows_max     = 40;
        issue_pct    = 70;
        ready_pct    = 80;
        ld_ready_pct = 80;
        lat_max      = 40;
        cache_pct    = 20;
        merge_pct    = 30;
        bad_pct      = 0;
        update_pct   = 3;
        orphan_pct   = 2;
        busy_pct     = 30;
        busy_len     = 12;
        busy_turn_from = -1;
        busy_turn_to   = -1;
        slow_pct     = 0;
        slow_lat     = 0;
        landed_merge_pct = 10;
        cut_pct      = 0;
        abort_plan.delete();
        reset_at     = -1;
        max_cycles   = 400000;
        ctx_set      = '0;
        bad_resp.delete();

        case (test_name)
            "strict", "relaxed", "errors", "abort", "aborts", "banks", "busy", "reset", "early_end", "early_end_abort",
            "early_end_relaxed": begin
                bit relaxed = (test_name == "relaxed" || test_name == "early_end_relaxed");
                njobs = 12;
                if (test_name == "errors") bad_pct = 40;
                if (test_name == "busy") begin
                    busy_pct = 90;
                    busy_len = 40;
                end
                if (test_name == "reset") begin
                    bad_pct  = 10;
                    reset_at = 2500;
                end
                for (int j = 0; j < njobs; j++) begin
                    int fmt = j % 6;
                    bit rel = relaxed || (test_name != "strict" && j % 2 == 1);
                    // Strides with every start offset, some crossing 4 KB
                    longint unsigned stride = row_bytes(fmt, pick_dim(fmt)) + 4 * $urandom_range(40);
                    set_job(j, fmt, 4, rel, 64'h1_0000_0000 * (j + 1) + 4 * $urandom_range(1000), 0);
                    jobs[j].dim = pick_dim(fmt);
                    if (fmt == `LG_FMT_INT4 && jobs[j].dim % 8 != 0) jobs[j].dim += 4;
                    stride = row_bytes(fmt, jobs[j].dim) + 4 * $urandom_range(40);
                    set_job(j, fmt, jobs[j].dim, rel, jobs[j].base, stride);
                end
                if (test_name == "abort") begin
                    abort_plan.push_back('{at: 3000, mask: 1 << 1});
                    bad_pct = 10;
                    lat_max = 200;
                end
                // Several queues at once, one more in the next cycle and one
                // while the others still drain, with rows that wait long
                if (test_name == "aborts") begin
                    abort_plan.push_back('{at: 2500, mask: (1 << 1) | (1 << 3)});
                    abort_plan.push_back('{at: 2501, mask: 1 << 4});
                    abort_plan.push_back('{at: 2600, mask: (1 << 5) | (1 << 0)});
                    lat_max          = 200;
                    slow_pct         = 4;
                    slow_lat         = 1500;
                    landed_merge_pct = 60;
                end
                // Lanes that end early move to their other bank while rows of
                // the bank they left are still to be walked
                if (test_name == "banks") begin
                    abort_plan.push_back('{at: 2000, mask: 1 << 2});
                    bad_pct          = 15;
                    lat_max          = 100;
                    slow_pct         = 6;
                    slow_lat         = 1200;
                    landed_merge_pct = 20;
                end
                // Bags that lg_index ends with an error while many of their
                // rows wait long for their walk, some of them failing
                if (test_name.substr(0, 8) == "early_end") begin
                    cut_pct          = 50;
                    bad_pct          = 8;
                    lat_max          = 120;
                    slow_pct         = 8;
                    slow_lat         = 600;
                    landed_merge_pct = 20;
                    ready_pct        = 40;
                    busy_pct         = 50;
                    num_bags         = 160;
                end
                for (int k = 0; k < num_bags; k++) add_bag($urandom_range(njobs - 1), $urandom_range(rows_max, rows_min));
                // Empty and single-row bags
                add_bag(0, 0);
                add_bag(1, 1);
                add_bag(2, 64);
                add_bag(3, 100);
            end
            "update": begin
                // Update rows of FP32, BF16 and FP16 jobs of several spans and
                // offsets between lane rows of every format, some of them failing
                int dims[] = '{4, 36, 128, 1024};
                njobs = 12;
                for (int j = 0; j < njobs; j++) begin
                    int fmt = (j < 9) ? j % 3 : 3 + j % 3;
                    int dim = (j < 9) ? dims[j % 4] : pick_dim(fmt);
                    int align = (fmt == `LG_FMT_BF16 || fmt == `LG_FMT_FP16) ? 2 : (fmt == `LG_FMT_FP8) ? 1 : 4;
                    longint unsigned stride;
                    if (fmt == `LG_FMT_INT4 && dim % 8 != 0) dim += 4;
                    stride = row_bytes(fmt, dim) + align * $urandom_range(40);
                    set_job(j, fmt, dim, j % 2, 64'h1_0000_0000 * (j + 1) + align * $urandom_range(1000), stride);
                end
                update_pct = 25;
                bad_pct    = 30;
                for (int k = 0; k < num_bags; k++) add_bag($urandom_range(njobs - 1), $urandom_range(rows_max, rows_min));
            end
            "abort_young": begin
                // Seven older lanes stream 4 KB FP32 rows and the update
                // context 4 KB update rows while the young INT8 bag of queue 7,
                // its rows landed and its end marker in, is aborted
                for (int j = 0; j < 3; j++) set_job(j, `LG_FMT_FP32, 1024, j % 2, 64'h5_0000_0000 * (j + 1), 4096);
                set_job(YOUNG_JOB, `LG_FMT_INT8, 128, 0, 64'h9_0000_0000 + 8, 160);
                for (int k = 0; k < 7; k++) add_bag(k % 3, 48);
                young_bag = bags.size();
                add_bag(YOUNG_JOB, 6);
                for (int k = 0; k < 16; k++) add_bag(k % 3, 24);
                issue_pct    = 100;
                ready_pct    = 90;
                ld_ready_pct = 100;
                lat_max      = 40;
                cache_pct    = 20;
                merge_pct    = 0;
                landed_merge_pct = 0;
                update_pct   = 50;
                orphan_pct   = 0;
                busy_pct     = 0;
            end
            "corners": begin
                // Dimension 4 and 1,024 in every format, every start offset
                int j = 0;
                for (int fmt = 0; fmt < 6; fmt++) begin
                    for (int d = 0; d < 2; d++) begin
                        int dim = (d == 0) ? 4 : 1024;
                        if (fmt == `LG_FMT_INT4 && dim == 4) dim = 8;
                        set_job(j, fmt, dim, j % 2, 64'h7_0000_0000 * (j + 1) + 64 * 63 + 4, row_bytes(fmt, dim) + 4);
                        for (int k = 0; k < 4; k++) add_bag(j, 20);
                        j++;
                    end
                end
                njobs = j;
            end
            "rate": begin
                // BF16 dimension 128, aligned rows, no stalls
                set_job(0, `LG_FMT_BF16, 128, 0, 64'h2_0000_0000, 256);
                set_job(2, `LG_FMT_BF16, 128, 0, 64'h3_0000_0000, 256);
                for (int k = 0; k < 200; k++) add_bag(k % 2 ? 2 : 0, 32);
                issue_pct    = 100;
                ready_pct    = 100;
                ld_ready_pct = 100;
                lat_max      = 0;
                cache_pct    = 34;
                merge_pct    = 0;
                landed_merge_pct = 0;
                update_pct   = 0;
                orphan_pct   = 0;
                busy_pct     = 0;
            end
            "busyrate": begin
                // As rate, with every (group, half) of one lane held busy in turn
                set_job(0, `LG_FMT_BF16, 128, 0, 64'h2_0000_0000, 256);
                set_job(2, `LG_FMT_BF16, 128, 0, 64'h3_0000_0000, 256);
                for (int k = 0; k < 200; k++) add_bag(k % 2 ? 2 : 0, 32);
                issue_pct       = 100;
                ready_pct       = 100;
                ld_ready_pct    = 100;
                lat_max         = 0;
                cache_pct       = 34;
                merge_pct       = 0;
                landed_merge_pct = 0;
                update_pct      = 0;
                orphan_pct      = 0;
                busy_pct        = 0;
                busy_turn_from = 300;
                busy_turn_to   = 2300;
            end
            "landrate": begin
                // FP32 dimension 1,024: 64-beat rows keep all three sources busy
                set_job(0, `LG_FMT_FP32, 1024, 0, 64'h4_0000_0000, 4096);
                for (int k = 0; k < 8; k++) add_bag(0, 6);
                issue_pct    = 100;
                ready_pct    = 100;
                ld_ready_pct = 100;
                lat_max      = 0;
                cache_pct    = 34;
                merge_pct    = 0;
                landed_merge_pct = 0;
                update_pct   = 0;
                orphan_pct   = 0;
                busy_pct     = 0;
            end
            default: begin
                $display("unknown test %s", test_name);
                $finish;
            end
        endcase
    endfunction

    // Main
    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "strict";
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        abort_valid  = 1'b0;
        abort_mask   = '0;
        frm_bank     = 1'b0;
        entry_orphan = '0;
        entry_nofill = '0;
        l0_valid     = 1'b0;
        l1_valid     = 1'b0;
        lc_valid     = 1'b0;
        lc_pair      = 1'b0;
        drop_valid   = 1'b0;
        wk_valid     = 1'b0;
        ul_valid     = 1'b0;
        ul_ready     = 1'b1;
        win_valid    = 1'b0;
        frm_valid    = 1'b0;
        dl_ready     = 1'b0;
        ld_ready     = 1'b0;
        acc_busy     = '0;
        uslot_ready  = '1;
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            free_entries.push_back(e);
            entries[e].busy = 0;
        end
        for (int l = 0; l < `LG_NUM_LANES; l++) begin
            lane_bag_id[l] = -1;
            lane_open[l]   = 0;
            lane_slot[l]   = $urandom_range(63);
            cur_bag[l]     = -1;
            lane_bank[l]   = 1'b0;
        end
        foreach (queue_abort_at[q]) queue_abort_at[q] = -1;
        for (int u = 0; u < `LG_NUM_USLOTS; u++) uslots[u].busy = 0;
        foreach (busy_until[k]) busy_until[k] = 0;
        jctx_valid   = 1'b0;
        jctx_job     = '0;
        jctx_info    = '0;
        job_valid    = '0;
        setup();
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        admit_jobs();
        if (reset_at > 0) begin
            run_traffic(reset_at);
            reset_in_traffic();
        end
        run_traffic(-1);
        repeat (10) @(negedge clk);
        finish_checks();
    end

    // Runs until the given cycle, or until every bag is done
    task automatic run_traffic(longint stop_at);
        while (cycle < max_cycles) begin
            @(negedge clk);
            cycle++;
            drive();
            if (stop_at >= 0 && cycle >= stop_at) break;
            if (stop_at < 0 && next_bag == bags.size() && bags_done() && entries_live == 0 && walk_q.size() == 0
                && late_q.size() == 0
                && updates_idle()) break;
        end
    endtask

    // Reset in mid-traffic with garbage on every input, then new bags, and
    // three landing beats and a frame in the first cycle after reset
    int reset_cycles = 0;

    task automatic reset_in_traffic();
        int first_job;
        if (entries_live == 0 || chunks_seen == 0) fail("reset test: no traffic in flight at the reset");
        $display("reset at cycle %0d with %0d entries live and %0d chunks delivered", cycle, entries_live, chunks_seen);
        rst_n = 1'b0;
        repeat (4) begin
            @(negedge clk);
            cycle++;
            frm_valid   = $urandom_range(1);
            frm_lane    = $urandom;
            frm_job     = $urandom;
            win_valid   = $urandom_range(1);
            win_lane    = $urandom;
            win_slot    = $urandom;
            win_end     = $urandom_range(1);
            wk_valid    = $urandom_range(1);
            wk_waiter   = $urandom;
            ul_valid    = $urandom_range(1);
            ul_slot     = $urandom;
            ul_job      = $urandom;
            ul_row      = $urandom;
            wk_entry    = $urandom;
            abort_valid = $urandom_range(1);
            l0_valid    = $urandom_range(1);
            l0_entry    = $urandom;
            l0_addr     = $urandom;
            l1_valid    = $urandom_range(1);
            l1_entry    = $urandom;
            l1_addr     = $urandom;
            lc_valid    = $urandom_range(1);
            lc_pair     = $urandom_range(1);
            lc_entry    = $urandom;
            lc_addr     = $urandom;
            drop_valid  = $urandom_range(1);
            drop_entry  = $urandom;
            drop_beats  = $urandom;
            dl_ready    = $urandom_range(1);
            ld_ready    = $urandom_range(1);
            acc_busy    = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            // Garbage taken from acc_busy, so the reset scenario draws the same numbers
            uslot_ready = acc_busy[`LG_NUM_USLOTS-1:0];
        end

        // Model state after reset
        drop_valid = 1'b0;
        bags.delete();
        next_bag   = 0;
        bags_ended = 0;
        free_entries.delete();
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            entries[e].busy = 0;
            free_entries.push_back(e);
        end
        foreach (chunk_used[c]) chunk_used[c] = 0;
        entries_live = 0;
        ring_head    = $urandom_range(`LG_NUM_CHUNKS - 1);
        open_key.delete();
        for (int k = 0; k < 3; k++) port_q[k].delete();
        walk_q.delete();
        late_q.delete();
        landed_key.delete();
        foreach (queue_abort_at[q]) queue_abort_at[q] = -1;
        for (int l = 0; l < `LG_NUM_LANES; l++) begin
            lane_bag_id[l] = -1;
            lane_open[l]   = 0;
            lane_slot[l]   = $urandom_range(63);
            cur_bag[l]     = -1;
            lane_bank[l]   = 1'b0;
        end
        last_use.delete();
        foreach (busy_until[k]) busy_until[k] = 0;
        adv_busy.delete();
        prev_adv     = 0;
        entry_orphan = '0;
        dds_total    = 0;
        walked_total = 0;
        for (int u = 0; u < `LG_NUM_USLOTS; u++) uslots[u].busy = 0;
        for (int k = 0; k < 40; k++) add_bag($urandom_range(11), $urandom_range(rows_max, rows_min));

        // Fetches of the first bag's rows start ahead of their lookups
        first_job = bags[0].job;
        for (int k = 0; k < 3 && k < bags[0].rows.size(); k++) begin
            int saved = lat_max;
            int e;
            lat_max   = 0;
            force_src = k;
            e = lookup(first_job, bags[0].rows[k]);
            if (e >= 0) entries[e].prefetch = 1;
            force_src = -1;
            lat_max   = saved;
        end

        @(negedge clk);
        cycle++;
        rst_n = 1'b1;
        drive();
        if (!(frm_valid && l0_valid && l1_valid && lc_valid)) fail("reset test: first cycle after reset carries no traffic");
    endtask

    function automatic bit updates_idle();
        for (int u = 0; u < `LG_NUM_USLOTS; u++) if (uslots[u].busy) return 0;
        return 1;
    endfunction

    function automatic bit bags_done();
        for (int l = 0; l < `LG_NUM_LANES; l++) if (lane_bag_id[l] >= 0) return 0;
        return 1;
    endfunction

    task automatic finish_checks();
        int passed = 0;
        int failed;
        if (cycle >= max_cycles) fail("timeout");
        foreach (bags[b]) begin
            if (!bags[b].ended && !bags[b].aborted) fail($sformatf("bag %0d never ended", b));
        end
        if (entries_live != 0) fail($sformatf("%0d entries still live", entries_live));
        if (lane_bank_idle !== {(2 * `LG_NUM_LANES) {1'b1}}) fail("lane banks not idle at the end");
        if (assemble_q_busy !== '0) fail("queues still busy at the end");
        for (int l = 0; l < `LG_NUM_LANES; l++) if (lane_open[l] != 0) fail($sformatf("lane %0d holds %0d slots", l, lane_open[l]));
        if (dds_total != walked_total) fail($sformatf("%0d releases for %0d walked waiters", dds_total, walked_total));
        for (int u = 0; u < `LG_NUM_USLOTS; u++) if (uslots[u].busy) fail($sformatf("update slot %0d never got its row", u));
        if (updates_issued > 0)
            $display("update: %0d lookups, %0d rows and %0d failed rows delivered, longest wait from walk to delivery %0d cycles, %0d rows walked before their slot was ready",
                     updates_issued, update_rows, update_fails, update_wait_max, update_rows_held);
        if (test_name == "update" && (update_rows == 0 || update_fails == 0)) fail("update test delivered no good or no failed update row");
        if (test_name == "update" && update_rows_held == 0) fail("update test held no walked row for its slot");
        $display("walks: %0d after landing, %0d dropped for a left bank", late_walks, left_drops);
        if ((test_name == "banks" || test_name == "aborts") && left_drops == 0) fail("no waiter of a left bank was walked");
        if (landed_merge_pct > 0 && late_walks == 0) fail("no lookup merged into a landed entry");
        foreach (queue_abort_at[q]) begin
            if (queue_abort_at[q] >= 0) begin
                $display("abort: longest time to clear a queue's busy bit %0d cycles", abort_clear_max);
                break;
            end
        end
        $display("%s: %0d bags, %0d chunks checked, %0d cycles, %0d waiters walked (%0d update)",
                 test_name, bags.size(), chunks_seen, cycle, walked_total, updates_walked);
        if (test_name == "rate") begin
            real rate = real'(chunks_seen * 2) / real'(last_dl - first_dl + 1);
            $display("rate: %0.3f beats per cycle delivered (BF16 dim 128, 8 lanes)", rate);
            if (rate < 1.9) fail("delivery below two beats per cycle");
        end
        if (test_name == "busyrate") begin
            real rate = real'(window_chunks * 2) / real'(busy_turn_to - busy_turn_from - 100);
            $display("rate: %0.3f beats per cycle delivered while one lane at a time is busy", rate);
            if (rate < 1.9) fail("delivery below two beats per cycle while one lane is busy");
        end
        if (busy_checked > 0) $display("busy: %0d chunks checked against acc_busy", busy_checked);
        if (beats_dropped > 0) $display("drop: %0d orphan beats reported dropped", beats_dropped);
        if (test_name == "landrate") begin
            real rate = real'(land_window_beats) / real'(land_window_cycles);
            $display("rate: %0.3f beats per cycle landed over %0d cycles with all three sources offering (two ports and the cache)",
                     rate, land_window_cycles);
            if (land_window_cycles < LAND_WINDOW / 4) fail("too few cycles with all three sources offering");
            if (rate < 3.2) fail("landing below 3.2 beats per cycle with a cache pair in most cycles");
        end
        if (test_name == "abort_young") begin
            if (young_abort_at < 0 || young_clear < 0) fail("young bag never aborted or its queue never cleared");
            else begin
                $display("abort: young lane of queue %0d cleared %0d cycles after its abort with %0d items, bound %0d + %0d in the output register; %0d other transfers meanwhile",
                         YOUNG_JOB >> 1, young_clear - young_abort_at, young_items, young_bound, young_out_wait, young_dl_wait);
                if (young_items < 2) fail("young lane held fewer than two items at its abort");
                if (young_clear - young_abort_at > young_bound + young_out_wait)
                    fail($sformatf("young lane of the aborted queue cleared %0d cycles after its abort, bound %0d",
                                   young_clear - young_abort_at, young_bound + young_out_wait));
            end
            if (update_rows == 0) fail("no update row delivered");
        end
        check_cover();
        failed = (errors != 0) ? 1 : 0;
        passed = 1 - failed;
        $display("%0d passed, %0d failed", passed, failed);
        if (errors != 0) $fatal(1, "%0d errors", errors);
        $finish;
    endtask

    // Landing rate while all three sources are loaded
    localparam LAND_WINDOW = 200;
    longint land_window_beats = 0;
    longint beats_dropped = 0;
    longint land_window_cycles = 0;

    always @(posedge clk) begin
        if (rst_n && cycle >= 40 && cycle < 40 + LAND_WINDOW) begin
            // Only cycles in which every source offers a beat count, so the
            // rate does not depend on how the rows were spread over sources
            if (l0_valid && l1_valid && lc_valid) begin
                land_window_cycles++;
                land_window_beats += 2 + (lc_ready ? (lc_pair ? 2 : 1) : 0);
            end
        end
    end

endmodule
