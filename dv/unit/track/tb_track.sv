`include "lg_defines.vh"

// lg_track unit testbench. Behavioural models of lg_index and lg_update (the
// lookups), lg_reconf (hazard table, invalidate, abort), the fetch path with a
// versioned row memory, and lg_assemble (landing reports, walk and delivery
// reports). Expected outcomes follow the tracker rules of the architecture
// document: one fetch per open row, exactly one walk per waiter after its
// row lands, no torn or stale row, and every entry and chunk back in its pool.
module tb_track;

    // Test knobs
    string  test_name;
    int     seed;
    int     rq_ready_pct = 80;
    int     wk_ready_pct = 80;
    int     lat_min = 4;
    int     lat_max = 40;
    int     dd_max = 8;
    int     err_pct = 0;
    int     orphan_drop_pct = 50;
    bit     hold_land = 1'b0;
    bit     hold_write = 1'b0;
    int     next_t0 = -1;
    int     next_t1 = -1;
    int     dd_fixed = 0;
    longint max_cycles = 400000;

    // Progress bounds of the progress test. The abort bound is the
    // specification's figure for a whole abort, and the walk bound is taken
    // equal to it.
    localparam int WALK_BOUND = 1000;
    localparam int ABORT_BOUND = 1000;

    bit clk = 1'b0;
    bit rst_n = 1'b0;
    longint cycle = 0;
    int errors = 0;
    longint checks = 0;

    always #5 clk = ~clk;

    // DUT ports
    logic                                abort_valid = 1'b0;
    logic [          `LG_NUM_QUEUES-1:0] abort_mask = '0;
    logic [          `LG_NUM_QUEUES-1:0] abort_active = '0;
    wire  [          `LG_NUM_QUEUES-1:0] track_q_busy;
    logic                                inv_valid = 1'b0;
    logic [             `LG_TABLE_W-1:0] inv_table = '0;
    logic [                         1:0] inv_slot_mask = '0;
    logic [          `LG_NUM_USLOTS-1:0] haz_valid = '0;
    logic [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key = '0;
    wire                                 haz_take_valid;
    wire  [             `LG_USLOT_W-1:0] haz_take_slot;
    wire  [               `LG_KEY_W-1:0] haz_take_key;
    wire  [          `LG_NUM_USLOTS-1:0] haz_write_ok;
    logic                                haz_release_valid = 1'b0;
    logic [             `LG_USLOT_W-1:0] haz_release_slot = '0;
    logic                                jctx_valid = 1'b0;
    logic [               `LG_JOB_W-1:0] jctx_job = '0;
    logic                                jctx_cache = 1'b0;
    logic [            `LG_NUM_JOBS-1:0] job_valid = '0;
    wire                                 trk_init_done;
    logic                                lk_valid = 1'b0;
    wire                                 lk_ready;
    logic [               `LG_JOB_W-1:0] lk_job = '0;
    logic [              `LG_LANE_W-1:0] lk_lane = '0;
    logic [               `LG_WIN_W-1:0] lk_slot = '0;
    logic                                lk_bank = 1'b0;
    logic [             `LG_TABLE_W-1:0] lk_table = '0;
    logic                                lk_gen_slot = 1'b0;
    logic [               `LG_ROW_W-1:0] lk_row = '0;
    logic [             `LG_BEATS_W-1:0] lk_beats = '0;
    logic                                ul_valid = 1'b0;
    wire                                 ul_ready;
    logic [             `LG_USLOT_W-1:0] ul_slot = '0;
    logic [               `LG_JOB_W-1:0] ul_job = '0;
    logic [             `LG_TABLE_W-1:0] ul_table = '0;
    logic                                ul_gen_slot = 1'b0;
    logic [               `LG_ROW_W-1:0] ul_row = '0;
    logic [             `LG_BEATS_W-1:0] ul_beats = '0;
    wire                                 rq_valid;
    logic                                rq_ready = 1'b0;
    wire  [             `LG_ENTRY_W-1:0] rq_entry;
    wire  [             `LG_TABLE_W-1:0] rq_table;
    wire                                 rq_gen_slot;
    wire  [               `LG_ROW_W-1:0] rq_row;
    wire  [             `LG_CHUNK_W-1:0] rq_chunk;
    wire  [             `LG_BEATS_W-1:0] rq_beats;
    wire                                 rq_fill;
    wire  [         `LG_NUM_ENTRIES-1:0] entry_orphan;
    wire  [         `LG_NUM_ENTRIES-1:0] entry_nofill;
    logic                                ld_valid = 1'b0;
    logic [             `LG_ENTRY_W-1:0] ld_entry = '0;
    logic                                ld_error = 1'b0;
    logic [                         1:0] ld_resp = '0;
    wire                                 ld_ready;
    wire                                 wk_valid;
    logic                                wk_ready = 1'b0;
    wire  [            `LG_WAITER_W-1:0] wk_waiter;
    wire  [             `LG_ENTRY_W-1:0] wk_entry;
    wire  [             `LG_CHUNK_W-1:0] wk_chunk;
    wire                                 wk_error;
    wire  [                         1:0] wk_resp;
    logic                                dd_valid = 1'b0;
    logic [             `LG_ENTRY_W-1:0] dd_entry = '0;

    lg_track dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .abort_valid   (abort_valid),
        .abort_mask    (abort_valid ? abort_mask : '0),
        .abort_active  (abort_active),
        .track_q_busy  (track_q_busy),
        .inv_valid     (inv_valid),
        .inv_table     (inv_table),
        .inv_slot_mask (inv_slot_mask),
        .haz_valid     (haz_valid),
        .haz_key       (haz_key),
        .haz_take_valid(haz_take_valid),
        .haz_take_slot (haz_take_slot),
        .haz_take_key  (haz_take_key),
        .haz_write_ok  (haz_write_ok),
        .haz_release_valid(haz_release_valid),
        .haz_release_slot(haz_release_slot),
        .jctx_valid    (jctx_valid),
        .jctx_job      (jctx_job),
        .jctx_cache    (jctx_cache),
        .job_valid     (job_valid),
        .trk_init_done (trk_init_done),
        .lk_valid      (lk_valid),
        .lk_ready      (lk_ready),
        .lk_job        (lk_job),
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
        .rq_valid      (rq_valid),
        .rq_ready      (rq_ready),
        .rq_entry      (rq_entry),
        .rq_table      (rq_table),
        .rq_gen_slot   (rq_gen_slot),
        .rq_row        (rq_row),
        .rq_chunk      (rq_chunk),
        .rq_beats      (rq_beats),
        .rq_fill       (rq_fill),
        .entry_orphan  (entry_orphan),
        .entry_nofill  (entry_nofill),
        .ld_valid      (ld_valid),
        .ld_entry      (ld_entry),
        .ld_error      (ld_error),
        .ld_resp       (ld_resp),
        .ld_ready      (ld_ready),
        .wk_valid      (wk_valid),
        .wk_ready      (wk_ready),
        .wk_waiter     (wk_waiter),
        .wk_entry      (wk_entry),
        .wk_chunk      (wk_chunk),
        .wk_error      (wk_error),
        .wk_resp       (wk_resp),
        .dd_valid      (dd_valid),
        .dd_entry      (dd_entry)
    );

    localparam int NUM_WAITERS = 520;
    localparam int NE = 512;

    function automatic longint make_key(int table_id, int gen, longint row);
        return (longint'(table_id) << 33) | (longint'(gen) << 32) | (row & 64'hFFFF_FFFF);
    endfunction

    function automatic int span_of(int beats);
        return (beats + 1) / 2;
    endfunction

    task automatic fail(string msg);
        errors++;
        if (errors <= 20) begin
            $display("ERROR cycle %0d: %s", cycle, msg);
        end
    endtask

    // ------------------------------------------------------------------
    // Row memory and hazard model (lg_reconf and lg_update)

    int     mem_ver[longint];
    bit     haz_held[8];
    longint haz_key_of[8];

    // lg_reconf's table: a take sets a slot at once, a release on
    // haz_release_* clears it a cycle later, one release per cycle
    bit     haz_table[8];
    int     release_q[$];
    bit     retake[8];
    longint release_at[8];
    longint t_release[8];
    int     gap_seen[8];

    typedef enum int {U_IDLE, U_QUEUED, U_TAKEN, U_HAVE, U_CANCEL} ustate_e;
    ustate_e us_state[8];
    longint  us_key[8];
    int      us_queue[8];
    int      us_ver[8];
    longint  us_t_take[8];
    int      writes_done = 0;
    int      cancels_done = 0;

    function automatic bit key_hazard(longint key);
        for (int s = 0; s < 8; s++) begin
            if (haz_held[s] && haz_key_of[s] == key) return 1'b1;
        end
        return 1'b0;
    endfunction

    function automatic bit key_update_busy(longint key);
        for (int s = 0; s < 8; s++) begin
            if (us_state[s] != U_IDLE && us_key[s] == key) return 1'b1;
        end
        return 1'b0;
    endfunction

    // ------------------------------------------------------------------
    // Waiters

    typedef struct {
        bit     busy;
        bit     issued;
        longint key;
        int     queue;
        longint t_accept;
        int     req_ver;
        bit     awaits;
        bit     walked;
        bit     dropped;
        bit     bank;
        int     entry;
        longint fetch_t_rq;
    } waiter_t;

    waiter_t wt[NUM_WAITERS];
    bit      lane_drain[8];
    bit      lane_bank[8];
    int      lane_queue[8];
    bit      queue_aborted[16];
    int      wk_count = 0;
    int      issued_count = 0;

    typedef struct {
        bit     upd;
        int     uslot;
        int     waiter;
        int     job;
        int     table_id;
        int     gen;
        longint row;
        int     beats;
    } look_t;

    look_t issue_q[$];
    look_t ul_q[$];
    int    issue_gap_pct = 0;

    // Invalidate of table slot inv_with_table.inv_with_slot sent with the
    // lookup of waiter inv_with, and the cycle it reached the tracker
    int     inv_with = -1;
    int     inv_with_table;
    int     inv_with_slot;
    longint inv_with_cycle;

    // Queue a gather lookup on a lane, taking the lane's next free slot
    int lane_next[8];
    task automatic queue_gather(int lane, int table_id, int gen, longint row, int beats);
        look_t l;
        int    w;
        int    tries;
        tries = 0;
        do begin
            w = lane * 64 + lane_next[lane];
            lane_next[lane] = (lane_next[lane] + 1) % 64;
            tries++;
            if (tries > 64) begin
                @(posedge clk);
                tries = 0;
            end
        end while (wt[w].busy);
        wt[w].busy    = 1'b1;
        wt[w].issued  = 1'b0;
        wt[w].walked  = 1'b0;
        wt[w].dropped = 1'b0;
        wt[w].key     = make_key(table_id, gen, row);
        wt[w].queue   = lane_queue[lane];
        wt[w].bank    = lane_bank[lane];
        l.upd      = 1'b0;
        l.uslot    = 0;
        l.waiter   = w;
        l.job      = lane_queue[lane] * 2;
        l.table_id = table_id;
        l.gen      = gen;
        l.row      = row;
        l.beats    = beats;
        issue_q.push_back(l);
    endtask

    task automatic queue_update(int s, int queue, int table_id, int gen, longint row, int beats);
        look_t l;
        int    w;
        w = 512 + s;
        while (us_state[s] != U_IDLE || wt[w].busy) @(posedge clk);
        wt[w].busy    = 1'b1;
        wt[w].issued  = 1'b0;
        wt[w].walked  = 1'b0;
        wt[w].dropped = 1'b0;
        wt[w].key     = make_key(table_id, gen, row);
        wt[w].queue   = queue;
        us_state[s]   = U_QUEUED;
        us_key[s]     = wt[w].key;
        us_queue[s]   = queue;
        l.upd      = 1'b1;
        l.uslot    = s;
        l.waiter   = w;
        l.job      = queue * 2;
        l.table_id = table_id;
        l.gen      = gen;
        l.row      = row;
        l.beats    = beats;
        ul_q.push_back(l);
    endtask

    // ------------------------------------------------------------------
    // Entries as seen at the fetch request and landing ports

    typedef struct {
        bit     valid;
        longint key;
        int     chunk;
        int     span;
        longint t_rq;
        bit     landed;
        bit     err;
        int     resp;
        int     ver;
        bit     torn;
        int     pend_dd;
        bit     dead;
        bit     fill;
        bit     nodata;
    } inc_t;

    inc_t   inc[NE];
    int     chunk_owner[512];
    int     rq_count = 0;
    int     rq_per_key[longint];
    longint t_inv[64][2];
    bit     expect_fill[longint];

    typedef struct {
        int     entry;
        longint key;
        longint t0;
        longint t1;
        longint tl;
        int     v0;
        int     v1;
        bit     s0;
        bit     s1;
        bit     err;
        bit     drop;
    } fetch_t;

    fetch_t fq[$];
    fetch_t ldq[$];
    bit     land_allowed[NE];
    longint err_row_mask = 0;

    typedef struct {
        longint t;
        int     entry;
        int     waiter;
    } dd_t;

    dd_t ddq[$];

    // ------------------------------------------------------------------
    // Cycle model

    // Nothing is accepted or sent while in reset
    always @(posedge clk) begin
        if (!rst_n && (lk_ready || ul_ready || ld_ready || rq_valid || wk_valid || haz_take_valid)) begin
            fail("a port is active during reset");
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;
            if (cycle > max_cycles) begin
                fail("cycle limit reached");
                finish_test();
            end
            step();
        end
    end

    task automatic step();
        int     w;
        int     e;
        longint key;
        fetch_t f;
        bit     found;

        // Release seen by the tracker in this cycle
        if (haz_release_valid) begin
            haz_table[haz_release_slot] = 1'b0;
            t_release[haz_release_slot] = cycle;
        end

        // Hazard take, ahead of the lookups taken in the same cycle, which
        // enter T0 behind it
        if (haz_take_valid) begin
            int s;
            s = haz_take_slot;
            checks++;
            if (us_state[s] != U_QUEUED && !retake[s]) fail($sformatf("take for update slot %0d that has no lookup", s));
            retake[s] = 1'b0;
            if (haz_take_key != us_key[s][38:0]) fail($sformatf("take for slot %0d with the wrong key", s));
            if (key_hazard(us_key[s])) fail("take of a row that already has a hazard");
            if (t_release[s] >= 0) begin
                int gap;
                gap = int'(cycle - t_release[s]);
                if (gap >= 0 && gap < 8) gap_seen[gap]++;
                t_release[s] = -1;
            end
            us_state[s]  = U_TAKEN;
            us_t_take[s] = cycle;
            us_ver[s]    = mem_ver.exists(us_key[s]) ? mem_ver[us_key[s]] : 0;
            haz_held[s]  = 1'b1;
            haz_key_of[s] = us_key[s];
        end

        // Lookup handshakes
        if (ul_valid && ul_ready) begin
            look_t l;
            l = ul_q.pop_front();
            wt[l.waiter].issued   = 1'b1;
            wt[l.waiter].t_accept = cycle;
            wt[l.waiter].req_ver  = mem_ver.exists(wt[l.waiter].key) ? mem_ver[wt[l.waiter].key] : 0;
            wt[l.waiter].awaits   = 1'b0;
            issued_count++;
        end else if (lk_valid && lk_ready) begin
            look_t l;
            l = issue_q.pop_front();
            key = wt[l.waiter].key;
            wt[l.waiter].issued   = 1'b1;
            wt[l.waiter].t_accept = cycle;
            wt[l.waiter].req_ver  = mem_ver.exists(key) ? mem_ver[key] : 0;
            wt[l.waiter].awaits   = key_hazard(key);
            issued_count++;
        end

        // Fetch requests
        if (rq_valid && rq_ready) begin
            e   = rq_entry;
            key = make_key(rq_table, rq_gen_slot, rq_row);
            checks++;
            rq_count++;
            if (rq_per_key.exists(key)) rq_per_key[key]++;
            else rq_per_key[key] = 1;
            if (inc[e].valid && (!inc[e].landed || inc[e].pend_dd != 0)) begin
                fail($sformatf("entry %0d fetched again while its last row is still in use", e));
            end
            if (inc[e].valid) begin
                for (int c = 0; c < inc[e].span; c++) begin
                    if (chunk_owner[(inc[e].chunk + c) % 512] == e) chunk_owner[(inc[e].chunk + c) % 512] = -1;
                end
            end
            for (int c = 0; c < span_of(rq_beats); c++) begin
                int cc;
                cc = (rq_chunk + c) % 512;
                if (chunk_owner[cc] >= 0) begin
                    int o;
                    o = chunk_owner[cc];
                    if (!inc[o].landed || inc[o].pend_dd != 0) begin
                        fail($sformatf("chunk %0d of entry %0d given to entry %0d", cc, o, e));
                    end
                    inc[o].dead = 1'b1;
                end
                chunk_owner[cc] = e;
            end
            inc[e].valid   = 1'b1;
            inc[e].key     = key;
            inc[e].chunk   = rq_chunk;
            inc[e].span    = span_of(rq_beats);
            inc[e].t_rq    = cycle;
            inc[e].landed  = 1'b0;
            inc[e].err     = 1'b0;
            inc[e].pend_dd = 0;
            inc[e].dead    = 1'b0;
            inc[e].torn    = 1'b0;
            inc[e].nodata  = 1'b0;
            inc[e].fill    = rq_fill;
            if (expect_fill.exists(key)) begin
                if (rq_fill != expect_fill[key]) begin
                    fail($sformatf("row %h fetched with fill %0d, its job's cache enable is %0d", key, rq_fill,
                                   expect_fill[key]));
                end
                expect_fill.delete(key);
            end
            f.entry = e;
            f.key   = key;
            f.t0    = cycle + $urandom_range(lat_max, lat_min);
            f.t1    = cycle + $urandom_range(lat_max, lat_min);
            if (next_t0 >= 0) begin
                f.t0 = cycle + next_t0;
                f.t1 = cycle + next_t1;
                next_t0 = -1;
            end
            f.tl    = ((f.t0 > f.t1) ? f.t0 : f.t1) + 1;
            f.s0    = 1'b0;
            f.s1    = 1'b0;
            f.err   = (err_pct > 0) && (((err_row_mask >> (rq_row % 64)) & 1) != 0);
            f.drop  = entry_orphan[e] && ($urandom_range(99, 0) < orphan_drop_pct);
            if (f.drop) begin
                f.tl = cycle + 1;
                f.s0 = 1'b1;
                f.s1 = 1'b1;
                f.v0 = -1;
                f.v1 = -1;
            end
            fq.push_back(f);
        end

        // Memory samples each beat of a row at its own time
        for (int i = fq.size() - 1; i >= 0; i--) begin
            if (!fq[i].s0 && cycle >= fq[i].t0) begin
                fq[i].v0 = mem_ver.exists(fq[i].key) ? mem_ver[fq[i].key] : 0;
                fq[i].s0 = 1'b1;
            end
            if (!fq[i].s1 && cycle >= fq[i].t1) begin
                fq[i].v1 = mem_ver.exists(fq[i].key) ? mem_ver[fq[i].key] : 0;
                fq[i].s1 = 1'b1;
            end
            if (fq[i].s0 && fq[i].s1 && cycle >= fq[i].tl) begin
                ldq.push_back(fq[i]);
                fq.delete(i);
            end
        end

        // Landing report taken
        if (ld_valid && ld_ready) begin
            e = ld_entry;
            found = 1'b0;
            for (int i = 0; i < ldq.size(); i++) begin
                if (!found && ldq[i].entry == e) begin
                    f = ldq[i];
                    ldq.delete(i);
                    found = 1'b1;
                end
            end
            if (!found) fail($sformatf("landing report of entry %0d that has no read", e));
            inc[e].landed = 1'b1;
            inc[e].err    = f.err;
            inc[e].resp   = f.err ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
            inc[e].ver    = f.v0;
            inc[e].torn   = !f.drop && (f.v0 != f.v1);

            // lg_assemble writes no beat of an orphan, read or dropped
            inc[e].nodata = f.drop || entry_orphan[e];
        end

        // Walk
        if (wk_valid && wk_ready) begin
            // Back to the testbench's numbering, lane * 64 + slot or 512 + slot
            w = wk_waiter[10] ? 512 + wk_waiter[2:0] : wk_waiter[9:7] * 64 + wk_waiter[5:0];
            e = wk_entry;
            wk_count++;
            checks++;
            handle_walk(w, e);
        end

        // Delivery report taken
        if (dd_valid) begin
            inc[dd_entry].pend_dd--;
        end

        // Update slots write once their row is in and the watermark allows
        for (int s = 0; s < 8; s++) begin
            if (us_state[s] == U_HAVE && haz_write_ok[s] && (!hold_write || cycle == release_at[s])
                && cycle > us_t_take[s] + 1) begin
                mem_ver[us_key[s]] = (mem_ver.exists(us_key[s]) ? mem_ver[us_key[s]] : 0) + 1;
                for (int i = 0; i < NUM_WAITERS; i++) begin
                    if (wt[i].busy && wt[i].issued && wt[i].awaits && wt[i].key == us_key[s]) begin
                        wt[i].req_ver = mem_ver[us_key[s]];
                        wt[i].awaits  = 1'b0;
                    end
                end
                release_slot(s, 1'b0);
                writes_done++;
            end
        end

        drive();
    endtask

    task automatic release_slot(int s, bit cancel);
        for (int i = 0; i < NUM_WAITERS; i++) begin
            if (wt[i].busy && wt[i].issued && wt[i].awaits && wt[i].key == us_key[s]) begin
                wt[i].awaits = 1'b0;
            end
        end
        haz_held[s] = 1'b0;
        release_q.push_back(s);
        us_state[s] = (cancel && !wt[512+s].walked) ? U_CANCEL : U_IDLE;
    endtask

    task automatic handle_walk(int w, int e);
        bit drop;
        if (w >= NUM_WAITERS || !wt[w].busy || !wt[w].issued) begin
            fail($sformatf("walk of waiter %0d that is not waiting", w));
            return;
        end
        if (wt[w].walked) begin
            fail($sformatf("waiter %0d walked twice", w));
            return;
        end
        wt[w].walked = 1'b1;
        if (w < 512 && wk_waiter[6] != wt[w].bank) fail($sformatf("waiter %0d walked with bank %0d", w, wk_waiter[6]));
        drop = (w < 512) ? lane_drain[w / 64] : (us_state[w-512] == U_CANCEL);

        // Orphans only hold waiters of the aborted queue
        if (entry_orphan[e] && !queue_aborted[wt[w].queue]) begin
            fail($sformatf("orphan entry %0d walks waiter %0d of a live queue", e, w));
        end

        if (wk_error && entry_orphan[e] && (!inc[e].valid || inc[e].key != wt[w].key || !inc[e].landed || !inc[e].err)) begin
            // WAIT_WRITE orphan, walked at once with no data
            if (wk_resp != `LG_AXI_RESP_OKAY) fail($sformatf("WAIT_WRITE orphan %0d walks with response %0d", e, wk_resp));
            if (!drop) fail($sformatf("WAIT_WRITE orphan %0d walks waiter %0d that is not dropped", e, w));
        end else begin
            if (!inc[e].valid || inc[e].key != wt[w].key) begin
                fail($sformatf("waiter %0d walked from entry %0d of another row", w, e));
            end else if (!inc[e].landed) begin
                fail($sformatf("waiter %0d walked from entry %0d before it landed", w, e));
            end else if (inc[e].dead) begin
                fail($sformatf("waiter %0d walked from entry %0d whose chunks were reused", w, e));
            end else if (wk_chunk != inc[e].chunk) begin
                fail($sformatf("walk of entry %0d with chunk %0d, fetched at %0d", e, wk_chunk, inc[e].chunk));
            end else if (wk_error != inc[e].err) begin
                fail($sformatf("walk of entry %0d with error %0d, landed with %0d", e, wk_error, inc[e].err));
            end else if (wk_error && wk_resp != inc[e].resp) begin
                fail($sformatf("walk of entry %0d with response %0d", e, wk_resp));
            end else if (!drop && !wk_error) begin
                if (inc[e].nodata) begin
                    fail($sformatf("waiter %0d of running queue %0d gets entry %0d, whose row was never written",
                                   w, wt[w].queue, e));
                end
                if (inc[e].torn) fail($sformatf("waiter %0d gets a torn row from entry %0d", w, e));
                if (w >= 512) begin
                    if (inc[e].ver != us_ver[w-512]) begin
                        fail($sformatf("update slot %0d reads version %0d, row is at %0d", w - 512, inc[e].ver, us_ver[w-512]));
                    end
                end else begin
                    if (wt[w].awaits) fail($sformatf("waiter %0d gets its row before the pending write", w));
                    if (inc[e].ver < wt[w].req_ver) begin
                        fail($sformatf("waiter %0d gets version %0d, needs %0d", w, inc[e].ver, wt[w].req_ver));
                    end
                end
                // no merge into an entry allocated before an invalidate
                begin
                    int tb;
                    int gn;
                    tb = int'(wt[w].key >> 33) & 63;
                    gn = int'(wt[w].key >> 32) & 1;
                    if (t_inv[tb][gn] != 0 && wt[w].t_accept > t_inv[tb][gn] && inc[e].t_rq < t_inv[tb][gn]) begin
                        fail($sformatf("waiter %0d merged into entry %0d allocated before an invalidate", w, e));
                    end
                end
            end
        end

        if (inc[e].valid) inc[e].pend_dd++;
        wt[w].dropped    = drop;
        wt[w].entry      = e;
        wt[w].fetch_t_rq = inc[e].valid ? inc[e].t_rq : -1;

        // The update model consumes its row
        if (w >= 512) begin
            int s;
            s = w - 512;
            if (!drop) begin
                if (us_state[s] != U_TAKEN) fail($sformatf("update slot %0d walked rq_start its take", s));
                else if (wk_error) begin
                    release_slot(s, 1'b0);
                    cancels_done++;
                end else us_state[s] = U_HAVE;
            end else begin
                us_state[s] = U_IDLE;
            end
        end

        begin
            dd_t d;
            d.t      = cycle + ((dd_fixed > 0) ? dd_fixed : $urandom_range(dd_max, 1));
            d.entry  = e;
            d.waiter = w;
            ddq.push_back(d);
        end
    endtask

    // Drive the next cycle's inputs
    task automatic drive();
        bit lk_valid_next;
        lk_valid_next = 1'b0;

        // lookups
        if (ul_q.size() > 0) begin
            ul_valid    <= 1'b1;
            ul_slot     <= ul_q[0].uslot;
            ul_job      <= ul_q[0].job;
            ul_table    <= ul_q[0].table_id;
            ul_gen_slot <= ul_q[0].gen[0];
            ul_row      <= ul_q[0].row[31:0];
            ul_beats    <= ul_q[0].beats;
        end else begin
            ul_valid <= 1'b0;
        end
        if (lk_valid && !lk_ready) begin
            // held until taken
        end else if (issue_q.size() > 0 && ($urandom_range(99, 0) >= issue_gap_pct)) begin
            lk_valid_next = 1'b1;
            lk_valid    <= 1'b1;
            lk_job      <= issue_q[0].job;
            lk_lane     <= issue_q[0].waiter / 64;
            lk_slot     <= issue_q[0].waiter % 64;
            lk_bank     <= wt[issue_q[0].waiter].bank;
            lk_table    <= issue_q[0].table_id;
            lk_gen_slot <= issue_q[0].gen[0];
            lk_row      <= issue_q[0].row[31:0];
            lk_beats    <= issue_q[0].beats;
        end else begin
            lk_valid <= 1'b0;
        end

        // hazard table as lg_reconf registers it
        for (int s = 0; s < 8; s++) begin
            if (haz_held[s]) haz_table[s] = 1'b1;
            haz_valid[s] <= haz_table[s];
            haz_key[s*`LG_KEY_W+:`LG_KEY_W] <= haz_key_of[s][38:0];
        end
        if (release_q.size() > 0) begin
            haz_release_valid <= 1'b1;
            haz_release_slot  <= release_q.pop_front();
        end else begin
            haz_release_valid <= 1'b0;
        end

        rq_ready <= ($urandom_range(99, 0) < rq_ready_pct);
        wk_ready <= ($urandom_range(99, 0) < wk_ready_pct);

        // landing reports, one at a time and held until taken
        if (!(ld_valid && !ld_ready)) begin
            ld_valid <= 1'b0;
            for (int i = 0; i < ldq.size(); i++) begin
                if (!hold_land || land_allowed[ldq[i].entry]) begin
                    ld_valid <= 1'b1;
                    ld_entry <= ldq[i].entry;
                    ld_error <= ldq[i].err;
                    ld_resp  <= ldq[i].err ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
                    break;
                end
            end
        end

        // delivery reports, one per cycle
        dd_valid <= 1'b0;
        for (int i = 0; i < ddq.size(); i++) begin
            if (ddq[i].t <= cycle) begin
                dd_valid <= 1'b1;
                dd_entry <= ddq[i].entry;
                wt[ddq[i].waiter].busy = 1'b0;
                ddq.delete(i);
                break;
            end
        end

        abort_valid <= 1'b0;
        inv_valid   <= 1'b0;
        if (inv_with >= 0 && lk_valid_next && issue_q[0].waiter == inv_with) begin
            inv_valid      <= 1'b1;
            inv_table      <= inv_with_table;
            inv_slot_mask  <= 2'b01 << inv_with_slot;
            inv_with_cycle = cycle + 1;
            inv_with       = -1;
        end
    endtask

    // ------------------------------------------------------------------
    // Directed helpers

    task automatic wait_cycles(int n);
        repeat (n) @(posedge clk);
    endtask

    function automatic bit all_done();
        for (int i = 0; i < NUM_WAITERS; i++) begin
            if (wt[i].busy) return 1'b0;
        end
        for (int s = 0; s < 8; s++) begin
            if (us_state[s] != U_IDLE) return 1'b0;
        end
        return issue_q.size() == 0 && ul_q.size() == 0 && fq.size() == 0 && ldq.size() == 0 && ddq.size() == 0;
    endfunction

    task automatic drain(string what);
        longint start;
        start = cycle;
        hold_land = 1'b0;
        while (!all_done()) begin
            @(posedge clk);
            if (cycle - start > 50000) begin
                fail($sformatf("%s: traffic does not drain (%0d lookups queued, %0d fetches, %0d landings, %0d reports)",
                               what, issue_q.size(), fq.size(), ldq.size(), ddq.size()));
                for (int i = 0; i < NUM_WAITERS; i++) begin
                    if (wt[i].busy && errors < 20) $display("  waiter %0d still waiting (issued %0d walked %0d)", i, wt[i].issued, wt[i].walked);
                end
                finish_test();
            end
        end
        wait_cycles(10);
        checks++;
        if (track_q_busy != 0) fail($sformatf("%s: queues %h still hold tracker resources", what, track_q_busy));
        if (haz_write_ok != 8'hFF) fail($sformatf("%s: watermark not clear (%b)", what, haz_write_ok));
    endtask

    // Every entry and chunk is back: 512 one-chunk rows are all taken and
    // fetched with no landing in between, on distinct entries and chunks.
    task automatic check_pools(string what);
        int     rq_start;
        longint start;
        drain(what);
        rq_start = rq_count;
        hold_land = 1'b1;
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
        for (int i = 0; i < NE; i++) begin
            queue_gather(i % 8, 63, 1, 64'h7000_0000 + longint'(i) * 977 + longint'(cycle % 1000) * 4096, 2);
        end
        start = cycle;
        while (rq_count - rq_start < NE && cycle - start < 3000) @(posedge clk);
        checks++;
        if (rq_count - rq_start != NE) begin
            fail($sformatf("%s: only %0d of 512 one-chunk rows allocated, so entries or chunks leaked", what, rq_count - rq_start));
        end
        drain(what);
    endtask

    // ------------------------------------------------------------------
    // Tests


    task automatic random_traffic(int n, int keys, int beats_max, int lanes, int update_pct, int inv_pct);
        for (int i = 0; i < n; i++) begin
            int     k;
            int     lane;
            longint row;
            k = $urandom_range(keys - 1, 0);
            row = longint'(k) * 1237 + 5;
            lane = $urandom_range(lanes - 1, 0);
            if (update_pct > 0 && $urandom_range(99, 0) < update_pct) begin
                int s;
                s = $urandom_range(7, 0);
                if (us_state[s] == U_IDLE && !wt[512+s].busy && !key_update_busy(make_key(k % 4, 0, row))) begin
                    queue_update(s, 15, k % 4, 0, row, 2);
                end
            end
            if (inv_pct > 0 && $urandom_range(999, 0) < inv_pct) begin
                @(negedge clk);
                inv_valid     = 1'b1;
                inv_table     = $urandom_range(3, 0);
                inv_slot_mask = 2'b01;
                t_inv[inv_table][0] = cycle + 1;
            end
            while (issue_q.size() > 16) @(posedge clk);
            if (!lane_drain[lane]) queue_gather(lane, k % 4, 0, row, $urandom_range(beats_max, 1));
            if ($urandom_range(9, 0) == 0) @(posedge clk);
        end
    endtask

    task automatic test_random();
        random_traffic(3000, 24, 12, 8, 0, 0);
        check_pools("random");
    endtask

    // Rows k | k << 7 fold to the same bucket under the tracker's hash, so
    // these fill one bucket and overflow into unhashed entries.
    task automatic test_bucket();
        for (int round = 0; round < 40; round++) begin
            for (int k = 0; k < 10; k++) begin
                queue_gather(k % 8, 0, 0, longint'(k) | (longint'(k) << 7), $urandom_range(4, 1));
                if ($urandom_range(1, 0) == 0) queue_gather((k + 3) % 8, 0, 0, longint'(k) | (longint'(k) << 7), 2);
            end
            wait_cycles($urandom_range(30, 0));
        end
        check_pools("bucket");
    endtask

    // A second lookup of a row meets its entry's landing in the same or an
    // adjacent cycle, at every offset through the pipeline.
    task automatic test_landmerge();
        rq_ready_pct = 100;
        for (int d = -2; d <= 8; d++) begin
            for (int rep = 0; rep < 3; rep++) begin
                longint row;
                int     e;
                longint t_b;
                row = 64'h100 + longint'((d + 2) * 3 + rep) * 64;
                hold_land = 1'b1;
                for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
                queue_gather(0, 1, 0, row, 3);
                while (!(fq.size() == 0 && ldq.size() == 1)) @(posedge clk);
                e = ldq[0].entry;
                queue_gather(1, 1, 0, row, 3);
                while (issue_q.size() != 0) @(posedge clk);
                t_b = cycle;
                while (cycle < t_b + d) @(posedge clk);
                land_allowed[e] = 1'b1;
                drain("landmerge");
            end
        end
        check_pools("landmerge");
    endtask

    task automatic test_full512();
        int rq_start;
        longint start;
        drain("full512");
        rq_ready_pct = 100;
        hold_land = 1'b1;
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
        rq_start = rq_count;
        for (int i = 0; i < NE; i++) queue_gather(i % 8, 2, 0, longint'(i) * 3 + 1, 2);
        start = cycle;
        while (rq_count - rq_start < NE && cycle - start < 2000) @(posedge clk);
        if (rq_count - rq_start != NE) fail($sformatf("only %0d of 512 rows in flight", rq_count - rq_start));
        // the 513th waits for an entry
        queue_update(0, 15, 2, 0, 64'h5555, 2);
        wait_cycles(200);
        checks++;
        if (us_state[0] != U_QUEUED || rq_count - rq_start != NE) fail("a 513th row was taken with every entry in flight");
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
        check_pools("full512");
    endtask

    // Gathers and updates of a few rows, with lookups parked behind hazards
    task automatic test_hazard();
        lat_max = 60;
        random_traffic(2500, 8, 2, 8, 8, 0);
        check_pools("hazard");
        if (writes_done == 0) fail("no update wrote its row");
    endtask

    // The gather of a row passes T0 rq_start, at and after the update's take
    // in T3, with beats read far apart, and must never see a torn or stale row.
    task automatic test_take_race();
        lat_min = 2;
        lat_max = 80;
        for (int d = -4; d <= 6; d++) begin
            for (int rep = 0; rep < 4; rep++) begin
                longint row;
                row = 64'h2000 + longint'((d + 4) * 4 + rep);
                queue_gather(2, 3, 0, row, 2);
                wait_cycles($urandom_range(3, 0));
                if (d < 0) begin
                    queue_gather(0, 3, 0, row, 2);
                    wait_cycles(-d);
                    queue_update(0, 15, 3, 0, row, 2);
                end else begin
                    queue_update(0, 15, 3, 0, row, 2);
                    wait_cycles(d);
                    queue_gather(0, 3, 0, row, 2);
                end
                queue_gather(1, 3, 0, row, 2);
                drain("take_race");
            end
        end
        check_pools("take_race");
    endtask

    // A gather parked for chunks while its row's hazard is released must
    // still be fetched.
    task automatic test_release_stall();
        longint row;
        row = 64'h3000;
        rq_ready_pct = 100;
        hold_land = 1'b1;
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
        // hazard on the row, its own read lands at once
        hold_write = 1'b1;
        queue_update(1, 15, 4, 0, row, 2);
        while (us_state[1] != U_TAKEN) @(posedge clk);
        while (ldq.size() == 0) @(posedge clk);
        land_allowed[ldq[0].entry] = 1'b1;
        // fill the ring with large rows
        for (int i = 0; i < 16; i++) queue_gather(i % 8, 4, 1, longint'(i) + 100, 64);
        while (issue_q.size() != 0) @(posedge clk);
        queue_gather(3, 4, 0, row, 2);
        wait_cycles(30);
        // the hazard goes when the update writes; then chunks come back
        hold_write = 1'b0;
        while (us_state[1] != U_IDLE) @(posedge clk);
        wait_cycles(5);
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
        drain("release_stall");
        check_pools("release_stall");
    endtask

    // Abort one of three queues with shared rows, row errors and updates
    task automatic test_abort();
        err_pct = 5;
        err_row_mask = 64'h0000_0000_0001_0010;
        lat_max = 120;
        for (int l = 0; l < 8; l++) lane_queue[l] = l % 3;
        fork
            random_traffic(1500, 12, 6, 8, 5, 0);
            begin
                wait_cycles(800);
                abort_queues(16'h0002);
            end
        join
        drain("abort");
        end_abort(1);
        check_pools("abort");
    endtask

    // Broadcast an abort of the queues in mask at the next clock edge
    task automatic abort_queues(bit [15:0] mask);
        @(negedge clk);
        abort_valid = 1'b1;
        abort_mask  = mask;
        for (int q = 0; q < 16; q++) begin
            if (mask[q]) do_abort(q);
        end
    endtask

    task automatic do_abort(int q);
        queue_aborted[q] = 1'b1;
        abort_active[q] = 1'b1;
        for (int l = 0; l < 8; l++) begin
            if (lane_queue[l] == q) lane_drain[l] = 1'b1;
        end
        // drop queued lookups of the queue
        for (int i = issue_q.size() - 1; i > 0; i--) begin
            if (wt[issue_q[i].waiter].queue == q) begin
                wt[issue_q[i].waiter].busy = 1'b0;
                issue_q.delete(i);
            end
        end
        for (int s = 0; s < 8; s++) begin
            if (us_queue[s] == q && (us_state[s] == U_TAKEN || us_state[s] == U_HAVE)) begin
                release_slot(s, 1'b1);
                cancels_done++;
            end
        end
    endtask

    // The lanes of the queue are framed again, in their other bank
    task automatic end_abort(int q);
        queue_aborted[q] = 1'b0;
        abort_active[q] = 1'b0;
        for (int l = 0; l < 8; l++) begin
            if (lane_queue[l] == q) begin
                lane_drain[l] = 1'b0;
                lane_bank[l]  = !lane_bank[l];
            end
        end
    endtask

    // An update of queue 1 holds a row, a gather of queue 0 waits for it in a
    // WAIT_WRITE entry, and queue 1 is aborted: the update is cancelled and
    // the gather reads the row as it was.
    task automatic test_cancel();
        longint row;
        lane_queue[0] = 0;
        lane_queue[1] = 1;
        rq_ready_pct = 100;
        for (int rep = 0; rep < 6; rep++) begin
            row = 64'h4000 + rep;
            hold_land = 1'b1;
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            queue_update(2, 1, 5, 0, row, 2);
            while (us_state[2] != U_TAKEN) @(posedge clk);
            wait_cycles(3);
            queue_gather(0, 5, 0, row, 2);
            wait_cycles(10 + rep);
            abort_queues(16'h0002);
            wait_cycles(2);
            drain("cancel");
            end_abort(1);
        end
        checks++;
        if (writes_done != 0) fail("a cancelled update wrote its row");
        check_pools("cancel");
    endtask

    // Only queue 1 waits on a row held by an update of queue 2: abort of
    // queue 1 walks the WAIT_WRITE entry at once, rq_start the release.
    task automatic test_wait_orphan();
        longint row;
        int     walked_before;
        lane_queue[0] = 0;
        lane_queue[1] = 1;
        rq_ready_pct = 100;
        row = 64'h5000;
        hold_land = 1'b1;
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
        queue_update(3, 2, 6, 0, row, 2);
        while (us_state[3] != U_TAKEN) @(posedge clk);
        wait_cycles(2);
        queue_gather(1, 6, 0, row, 2);
        queue_gather(1, 6, 0, row, 2);
        wait_cycles(10);
        walked_before = wk_count;
        abort_queues(16'h0002);
        wait_cycles(20);
        checks++;
        if (wk_count - walked_before != 2) fail($sformatf("WAIT_WRITE orphan walked %0d of 2 waiters rq_start the release", wk_count - walked_before));
        if (!haz_held[3]) fail("hazard released early");
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
        drain("wait_orphan");
        end_abort(1);
        check_pools("wait_orphan");
    endtask

    // Queues 0 and 1 wait on a row held by an update of queue 2. Each queue
    // gets a WAIT_WRITE entry of its own, so the abort of queue 1 walks its
    // two waiters at once, and queue 0 still gets the row after the release.
    task automatic test_wait_shared();
        longint row;
        int     walked_before;
        int     requests_before;
        lane_queue[0] = 0;
        lane_queue[1] = 1;
        rq_ready_pct = 100;
        row = 64'h5200;
        hold_land = 1'b1;
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
        queue_update(3, 2, 6, 0, row, 2);
        while (us_state[3] != U_TAKEN) @(posedge clk);
        wait_cycles(2);
        requests_before = rq_count;
        queue_gather(0, 6, 0, row, 2);
        queue_gather(1, 6, 0, row, 2);
        queue_gather(0, 6, 0, row, 2);
        queue_gather(1, 6, 0, row, 2);
        wait_cycles(10);
        walked_before = wk_count;
        abort_queues(16'h0002);
        wait_cycles(20);
        checks++;
        if (wk_count - walked_before != 2) begin
            fail($sformatf("abort walked %0d waiters before the release, expected the 2 of queue 1", wk_count - walked_before));
        end
        if (!haz_held[3]) fail("hazard released early");
        for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
        drain("wait_shared");
        end_abort(1);
        checks++;
        if (rq_count - requests_before != 1) begin
            fail($sformatf("%0d fetches after the release, expected 1 for queue 0", rq_count - requests_before));
        end
        check_pools("wait_shared");
    endtask

    // The abort of the only queue waiting in a WAIT_WRITE entry arrives
    // around the cycle in which the hazard is released.
    task automatic test_abort_release();
        lane_queue[1] = 1;
        rq_ready_pct = 100;
        for (int d = -3; d <= 3; d++) begin
            longint row;
            row = 64'h5100 + d + 3;
            hold_write = 1'b1;
            queue_update(3, 2, 6, 0, row, 2);
            while (us_state[3] != U_HAVE) @(posedge clk);
            queue_gather(1, 6, 0, row, 2);
            wait_cycles(10);
            if (d < 0) begin
                abort_queues(16'h0002);
                wait_cycles(-d);
                hold_write = 1'b0;
            end else begin
                hold_write = 1'b0;
                wait_cycles(d);
                abort_queues(16'h0002);
            end
            drain("abort_release");
            end_abort(1);
        end
        check_pools("abort_release");
    endtask

    // A gather in T2 while an update of another row takes its hazard in T3
    // still merges into the open entry of its own row.
    task automatic test_take_merge();
        rq_ready_pct = 100;
        for (int d = 0; d < 5; d++) begin
            longint row_a;
            longint row_b;
            row_a = 64'h6000 + d * 2;
            row_b = 64'h6001 + d * 2;
            hold_land = 1'b1;
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            rq_per_key.delete();
            queue_gather(0, 7, 0, row_a, 2);
            while (issue_q.size() != 0) @(posedge clk);
            wait_cycles(6);
            queue_update(4, 15, 7, 0, row_b, 2);
            wait_cycles(d);
            queue_gather(1, 7, 0, row_a, 2);
            wait_cycles(10);
            checks++;
            if (rq_per_key[make_key(7, 0, row_a)] != 1) fail($sformatf("offset %0d: open row fetched twice next to a take", d));
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
            drain("take_merge");
        end
        check_pools("take_merge");
    endtask

    // Lookups of one row right behind its allocation, after the bucket way
    // held another row, merge with it instead of allocating again.
    task automatic test_back_to_back();
        rq_ready_pct = 100;
        for (int d = 0; d < 4; d++) begin
            longint r0;
            longint r1;
            r0 = longint'(d + 1) | (longint'(d + 1) << 7);
            r1 = longint'(d + 9) | (longint'(d + 9) << 7);
            rq_per_key.delete();
            hold_land = 1'b1;
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            queue_gather(0, 8, 0, r0, 2);
            queue_gather(1, 8, 0, r1, 2);
            for (int k = 0; k < d; k++) queue_gather(2 + k, 8, 0, r1, 2);
            queue_gather(7, 8, 0, r1, 2);
            queue_gather(6, 8, 0, r0, 2);
            wait_cycles(20);
            checks++;
            if (rq_per_key[make_key(8, 0, r0)] != 1 || rq_per_key[make_key(8, 0, r1)] != 1) begin
                fail($sformatf("back-to-back lookups of one row fetched it more than once (%0d, %0d)",
                               rq_per_key[make_key(8, 0, r0)], rq_per_key[make_key(8, 0, r1)]));
            end
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
            drain("back_to_back");
        end
        check_pools("back_to_back");
    endtask

    // An update of a row whose earlier read it cannot merge into (unhashed in
    // a full bucket, or marked by an invalidate) must not write until that
    // read has landed, or the read's second beat sees the new row.
    task automatic test_watermark();
        rq_ready_pct = 100;
        for (int variant = 0; variant < 2; variant++) begin
            longint row;
            int     g;
            row = (variant == 0) ? (longint'(20) | (longint'(20) << 7)) : 64'h7700;
            hold_land = 1'b1;
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            if (variant == 0) begin
                // fill the bucket
                for (int k = 1; k <= 4; k++) queue_gather(k, 9, 0, longint'(k) | (longint'(k) << 7), 2);
                while (issue_q.size() != 0) @(posedge clk);
                wait_cycles(8);
            end
            next_t0 = 2;
            next_t1 = 300;
            queue_gather(0, 9, 0, row, 2);
            while (fq.size() == 0 || fq[fq.size()-1].key != make_key(9, 0, row)) @(posedge clk);
            g = fq[fq.size()-1].entry;
            if (variant == 1) begin
                wait_cycles(2);
                @(negedge clk);
                inv_valid     = 1'b1;
                inv_table     = 9;
                inv_slot_mask = 2'b01;
                t_inv[9][0]   = cycle + 1;
                wait_cycles(2);
            end
            queue_update(5, 15, 9, 0, row, 2);
            while (us_state[5] != U_TAKEN) @(posedge clk);
            wait_cycles(6);
            for (int i = 0; i < NE; i++) land_allowed[i] = (i != g);
            wait_cycles(60);
            checks++;
            if (us_state[5] != U_HAVE) fail($sformatf("variant %0d: update wrote before an earlier read of its row landed", variant));
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
            drain("watermark");
            for (int t = 0; t < 64; t++) t_inv[t][0] = 0;
        end
        check_pools("watermark");
    endtask

    // One lookup per cycle sustained, with new rows and with merges
    task automatic test_rate();
        longint start;
        int     n;
        rq_ready_pct = 100;
        wk_ready_pct = 100;
        lat_min = 4;
        lat_max = 12;
        dd_max = 2;
        for (int pass = 0; pass < 2; pass++) begin
            n = issued_count;
            start = cycle;
            for (int i = 0; i < 2000; i++) begin
                longint row;
                row = (pass == 0) ? longint'(i) * 7919 : longint'(i / 4) * 31;
                while (issue_q.size() > 8) @(posedge clk);
                queue_gather(i % 8, 10, 0, row, 2);
            end
            while (issue_q.size() != 0) @(posedge clk);
            checks++;
            $display("rate: %0s rows, %0d lookups in %0d cycles", (pass == 0) ? "new" : "merged",
                     issued_count - n, cycle - start);
            if ((issued_count - n) * 100 < (cycle - start) * 95) begin
                fail($sformatf("lookup rate below 0.95 per cycle (%0d in %0d cycles)", issued_count - n, cycle - start));
            end
            drain("rate");
        end
        check_pools("rate");
    endtask

    // Reset in mid-traffic, then lookups from the first cycle after it
    task automatic test_reset();
        fork
            random_traffic(600, 16, 8, 8, 5, 0);
            begin
                wait_cycles(300);
                @(negedge clk);
                rst_n = 1'b0;
            end
        join_any
        while (rst_n) @(posedge clk);
        disable fork;
        @(negedge clk);
        reset_model();
        lk_valid  = 1'b0;
        ul_valid  = 1'b0;
        ld_valid  = 1'b0;
        dd_valid  = 1'b0;
        rq_ready  = 1'b0;
        wk_ready  = 1'b0;
        haz_valid = '0;
        repeat (3) @(posedge clk);
        queue_gather(0, 11, 0, 64'h9000, 2);
        queue_gather(1, 11, 0, 64'h9000, 2);
        @(negedge clk);
        rst_n = 1'b1;
        random_traffic(300, 16, 8, 8, 5, 0);
        check_pools("reset");
    endtask

    task automatic reset_model();
        for (int i = 0; i < NUM_WAITERS; i++) begin
            wt[i].busy   = 1'b0;
            wt[i].walked = 1'b0;
        end
        for (int i = 0; i < NE; i++) inc[i].valid = 1'b0;
        for (int i = 0; i < 512; i++) chunk_owner[i] = -1;
        for (int s = 0; s < 8; s++) begin
            us_state[s]  = U_IDLE;
            haz_held[s]  = 1'b0;
            haz_table[s] = 1'b0;
            t_release[s] = -1;
            retake[s]    = 1'b0;
        end
        release_q.delete();
        for (int l = 0; l < 8; l++) lane_next[l] = 0;
        issue_q.delete();
        ul_q.delete();
        fq.delete();
        ldq.delete();
        ddq.delete();
    endtask

    // An invalidate of a row's table slot meets the row's lookup at every
    // stage from its take to after its allocation. A second lookup of the row
    // taken after the invalidate must get an entry of its own, so the row is
    // fetched twice whichever stage the first lookup was in.
    int stale_allocs = 0;
    always @(posedge clk) begin
        if (rst_n && dut.alloc_valid && dut.s3_stale_reg) stale_allocs++;
    end

    task automatic test_inv_pipe();
        rq_ready_pct = 100;
        for (int d = 0; d <= 8; d++) begin
            for (int rep = 0; rep < 3; rep++) begin
                longint row;
                longint key;
                longint t_take;
                int     first;
                row = 64'h3000 + longint'(d * 8 + rep) * 64;
                key = make_key(5, 1, row);
                hold_land = 1'b1;
                for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
                queue_gather(0, 5, 1, row, 2);
                first = issue_q[issue_q.size()-1].waiter;
                while (!wt[first].issued) @(posedge clk);
                t_take = wt[first].t_accept;
                while (cycle < t_take + d - 1) @(posedge clk);
                @(negedge clk);
                inv_valid     = 1'b1;
                inv_table     = 5;
                inv_slot_mask = 2'b10;
                t_inv[5][1]   = cycle + 1;
                @(posedge clk);
                queue_gather(1, 5, 1, row, 2);
                while (issue_q.size() != 0) @(posedge clk);
                wait_cycles(8);
                drain("inv_pipe");
                checks++;
                if (rq_per_key[key] != 2) begin
                    fail($sformatf("offset %0d: row fetched %0d times around an invalidate, expected 2", d, rq_per_key[key]));
                end
            end
        end
        checks++;
        $display("inv_pipe: %0d allocations of lookups that an invalidate passed in the pipeline", stale_allocs);
        if (stale_allocs == 0) fail("no invalidate met a lookup between its take and its allocation");
        for (int t = 0; t < 64; t++) t_inv[t][1] = 0;
        check_pools("inv_pipe");
    endtask

    // Cache enable comes from each job's own context, written at admission.
    // Lanes of two jobs take rows of one table, and every new hashed row of
    // the job without the cache goes to lg_cache without a fill.
    task automatic write_context(int job, bit cache);
        @(negedge clk);
        job_valid[job] = 1'b0;
        @(negedge clk);
        jctx_valid = 1'b1;
        jctx_job   = job[`LG_JOB_W-1:0];
        jctx_cache = cache;
        @(negedge clk);
        jctx_valid     = 1'b0;
        job_valid[job] = 1'b1;
    endtask

    task automatic test_cache_ctx();
        for (int round = 0; round < 4; round++) begin
            int off_job;
            int on_job;
            off_job = 2 * (round + 2);
            on_job  = 2 * (round + 6);
            write_context(off_job, 1'b0);
            write_context(on_job, 1'b1);
            lane_queue[0] = off_job / 2;
            lane_queue[1] = on_job / 2;
            for (int i = 0; i < 100; i++) begin
                bit     off;
                longint row;
                off = $urandom_range(1, 0);
                row = 64'h5000 + longint'(round * 1000 + i) * 3;
                expect_fill[make_key(2, 0, row)] = !off;
                queue_gather(off ? 0 : 1, 2, 0, row, $urandom_range(8, 1));
            end
            drain("cache_ctx");
            checks++;
            if (expect_fill.size() != 0) fail($sformatf("%0d rows of the cache test were never fetched", expect_fill.size()));
            write_context(off_job, 1'b1);
        end
        lane_queue[0] = 0;
        lane_queue[1] = 0;
        check_pools("cache_ctx");
    endtask

    task automatic test_invalidate();
        random_traffic(2000, 12, 4, 8, 0, 15);
        check_pools("invalidate");
    endtask

    // Release one update slot's hazard and take it again on the same row
    // gap cycles later, for gaps 0 to 4, while gathers of the row pass every
    // stage. A lookup taken in cycle k takes the hazard in T3 five cycles
    // later, so the retake is queued gap - 5 cycles from the release.
    task automatic queue_retake(int s, int queue, int table_id, longint row);
        look_t l;
        while (wt[512+s].busy) @(posedge clk);
        wt[512+s].busy    = 1'b1;
        wt[512+s].issued  = 1'b0;
        wt[512+s].walked  = 1'b0;
        wt[512+s].dropped = 1'b0;
        wt[512+s].key     = make_key(table_id, 0, row);
        wt[512+s].queue   = queue;
        retake[s]         = 1'b1;
        l.upd      = 1'b1;
        l.uslot    = s;
        l.waiter   = 512 + s;
        l.job      = queue * 2;
        l.table_id = table_id;
        l.gen      = 0;
        l.row      = row;
        l.beats    = 2;
        ul_q.push_back(l);
    endtask

    task automatic test_haz_gap();
        rq_ready_pct = 100;
        lat_min = 2;
        lat_max = 30;
        for (int g = 0; g <= 4; g++) begin
            for (int rep = 0; rep < 4; rep++) begin
                longint row;
                longint r;
                row = 64'hA000 + longint'(g * 8 + rep);
                hold_write = 1'b1;
                queue_update(6, 14, 12, 0, row, 2);
                while (us_state[6] != U_HAVE || !haz_write_ok[6]) @(posedge clk);
                @(negedge clk);
                r = cycle + 12;
                release_at[6] = r;
                for (int k = 0; k < 16; k++) queue_gather(k % 8, 12, 0, row, 2);
                while (cycle < r + g - 5) @(negedge clk);
                us_key[6] = make_key(12, 0, row);
                queue_retake(6, 14, 12, row);
                while (us_state[6] != U_TAKEN && us_state[6] != U_HAVE) @(posedge clk);
                for (int k = 0; k < 8; k++) queue_gather(k, 12, 0, row, 2);
                wait_cycles(10);
                hold_write = 1'b0;
                release_at[6] = -1;
                drain("haz_gap");
            end
        end
        for (int g = 0; g <= 4; g++) begin
            checks++;
            $display("gap %0d: %0d retakes", g, gap_seen[g]);
            if (gap_seen[g] == 0) fail($sformatf("no retake %0d cycles after a release", g));
        end
        check_pools("haz_gap");
    endtask

    // Merges into landed entries that reach T3 while the entry's count is
    // zero, so that the entry is freeable, seen from the testbench
    int direct_at_zero = 0;
    int direct_with_abort = 0;
    always @(posedge clk) begin
        if (rst_n && dut.s3_valid_reg && dut.s3_merge_reg && dut.s3_direct_reg) begin
            if (dut.e_count[{dut.s3_bucket_reg, dut.s3_way_reg}*10+:10] == 0) direct_at_zero++;
            if (abort_valid) direct_with_abort++;
        end
    end

    // A lookup merges into a landed entry in the cycle its last waiter is
    // reported and the entry could be freed, at every offset around it, half
    // of the time with an abort of the merging queue in the same cycle. Then
    // a running queue merges into an unlanded entry of the aborting queue
    // around the abort, and the entry must not become an orphan.
    task automatic test_landfree();
        rq_ready_pct = 100;
        wk_ready_pct = 100;
        lat_min = 4;
        lat_max = 6;
        dd_fixed = 3;
        lane_queue[0] = 0;
        lane_queue[1] = 1;
        for (int d = 0; d <= 8; d++) begin
            for (int rep = 0; rep < 6; rep++) begin
                longint row;
                row = 64'hB000 + longint'(d * 8 + rep);
                queue_gather(0, 13, 0, row, 2);
                while (open_entry_of(make_key(13, 0, row)) < 0) @(posedge clk);
                while (open_entry_of(make_key(13, 0, row)) >= 0) @(posedge clk);
                wait_cycles(d);
                @(negedge clk);
                queue_gather(1, 13, 0, row, 2);
                if (rep % 2 == 1) begin
                    // the abort meets the lookup in T2, T3 or the cycle after
                    wait_cycles(4 + d % 3);
                    abort_queues(16'h0002);
                end
                drain("landfree");
                if (rep % 2 == 1) end_abort(1);
            end
        end
        checks++;
        $display("merges into landed entries at count zero: %0d, with an abort: %0d", direct_at_zero, direct_with_abort);
        if (direct_at_zero == 0 || direct_with_abort == 0) fail("no merge into a landed entry met a free or an abort");

        hold_land = 1'b1;
        for (int d = 0; d <= 6; d++) begin
            longint row;
            row = 64'hB800 + longint'(d);
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            queue_gather(1, 13, 0, row, 2);
            while (issue_q.size() != 0) @(posedge clk);
            wait_cycles(8);
            @(negedge clk);
            queue_gather(0, 13, 0, row, 2);
            wait_cycles(d);
            abort_queues(16'h0002);
            wait_cycles(10);
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b1;
            drain("landfree");
            end_abort(1);
            hold_land = 1'b1;
        end
        hold_land = 1'b0;
        check_pools("landfree");
    endtask

    // A hot row looked up in every other lookup for thousands of cycles,
    // between rows that are new. Merges into the hot entry stop once the
    // ring has moved half its length past it, so it is freed and fetched again
    // and the ring never stalls on it.
    task automatic test_hot();
        longint hot;
        longint start;
        int     n;
        rq_ready_pct = 100;
        wk_ready_pct = 100;
        lat_min = 4;
        lat_max = 40;
        hot = 64'h0C0F_FEE0;
        rq_per_key.delete();
        n = issued_count;
        start = cycle;
        for (int i = 0; i < 6000; i++) begin
            while (issue_q.size() > 8) @(posedge clk);
            if (i % 2 == 0) queue_gather(i % 8, 14, 0, hot, 2);
            else queue_gather(i % 8, 14, 0, 64'h20000 + longint'(i) * 13, $urandom_range(6, 1));
        end
        while (issue_q.size() != 0) @(posedge clk);
        checks++;
        $display("rate: hot row, %0d lookups in %0d cycles, hot row fetched %0d times", issued_count - n,
                 cycle - start, rq_per_key[make_key(14, 0, hot)]);
        if ((issued_count - n) * 100 < (cycle - start) * 90) begin
            fail($sformatf("lookup rate below 0.9 per cycle with a hot row (%0d in %0d cycles)", issued_count - n, cycle - start));
        end
        if (rq_per_key[make_key(14, 0, hot)] < 2) fail("the hot row's entry was never freed");
        check_pools("hot");
    endtask

    function automatic int open_entry_of(longint key);
        for (int e = 0; e < NE; e++) begin
            if (inc[e].valid && inc[e].key == key && !inc[e].landed) return e;
        end
        return -1;
    endfunction

    task automatic expect_busy(string what, bit [15:0] expected);
        checks++;
        if ((track_q_busy & 16'h000F) != expected) begin
            fail($sformatf("%s: queues %04h busy, expected %04h", what, track_q_busy & 16'h000F, expected));
        end
    endtask

    // Progress bounds, with lg_fetch and lg_assemble always ready and every
    // fetch landing 150 to 200 cycles after its request, near the 200-cycle
    // latency of the performance targets. Queue 1 is aborted three times in
    // mid-traffic, and its lanes stay idle until the abort bound has passed.
    task automatic test_progress();
        rq_ready_pct = 100;
        wk_ready_pct = 100;
        lat_min = 150;
        lat_max = 200;
        lg_track_progress_pkg::walk_bound = WALK_BOUND;
        lg_track_progress_pkg::abort_bound = ABORT_BOUND;
        for (int l = 0; l < 8; l++) lane_queue[l] = l % 3;
        fork
            random_traffic(6000, 48, 6, 8, 0, 0);
            begin
                for (int rep = 0; rep < 3; rep++) begin
                    wait_cycles(1500);
                    abort_queues(16'h0002);
                    wait_cycles(ABORT_BOUND + 200);
                    end_abort(1);
                end
            end
        join
        drain("progress");
        checks++;
        $display("progress: walk %0d cycles at worst (bound %0d), abort %0d cycles at worst (bound %0d)",
                 lg_track_progress_pkg::walk_worst, WALK_BOUND, lg_track_progress_pkg::abort_worst, ABORT_BOUND);
        if (lg_track_progress_pkg::abort_worst == 0) fail("no abort found a busy queue");
        check_pools("progress");
    endtask

    // Queues 1 and 2 are aborted in one cycle and queue 3 in the next. Row A
    // has waiters of queues 1 and 2, row B of 1 and 0, row C of 2 and 3, and
    // every read is held. A is an orphan at once, B stays shared with queue
    // 0, and C becomes an orphan with the second abort. A queue stays busy
    // only while one of its orphans is being read.
    task automatic test_abort_multi();
        longint ra;
        longint rb;
        longint rc;
        int     ea;
        int     eb;
        int     ec;
        rq_ready_pct = 100;
        for (int rep = 0; rep < 3; rep++) begin
            ra = 64'hC000 + longint'(rep) * 16;
            rb = ra + 1;
            rc = ra + 2;
            for (int l = 0; l < 8; l++) lane_queue[l] = l % 4;
            hold_land = 1'b1;
            for (int i = 0; i < NE; i++) land_allowed[i] = 1'b0;
            queue_gather(1, 15, 0, ra, 2);
            queue_gather(2, 15, 0, ra, 2);
            queue_gather(5, 15, 0, rb, 2);
            queue_gather(0, 15, 0, rb, 2);
            queue_gather(2, 15, 0, rc, 2);
            queue_gather(3, 15, 0, rc, 2);
            while (issue_q.size() != 0) @(posedge clk);
            wait_cycles(12);
            ea = open_entry_of(make_key(15, 0, ra));
            eb = open_entry_of(make_key(15, 0, rb));
            ec = open_entry_of(make_key(15, 0, rc));
            checks++;
            if (ea < 0 || eb < 0 || ec < 0) fail("rows of the abort test were not fetched");
            for (int i = 0; i < NE; i++) land_allowed[i] = (i != ea && i != eb && i != ec);

            // Lookups of the aborted queues still in the pipeline get orphans
            // of their own, which land on their own
            queue_gather(1, 15, 0, ra + 3, 2);
            queue_gather(6, 15, 0, ra + 4, 2);
            queue_gather(3, 15, 0, ra + 5, 2);
            wait_cycles(rep);
            abort_queues(16'h0006);
            abort_queues(16'h0008);
            wait_cycles(40);
            expect_busy("orphans A and C held", 16'h000E);
            checks++;
            if (!entry_orphan[ea] || entry_orphan[eb] || !entry_orphan[ec]) begin
                fail($sformatf("orphan flags A %0d B %0d C %0d, expected 1 0 1", entry_orphan[ea], entry_orphan[eb],
                               entry_orphan[ec]));
            end
            land_allowed[ea] = 1'b1;
            wait_cycles(30);
            expect_busy("orphan C held, shared B held", 16'h000C);
            land_allowed[ec] = 1'b1;
            wait_cycles(30);
            expect_busy("shared B held", 16'h0000);
            land_allowed[eb] = 1'b1;
            drain("abort_multi");
            for (int q = 1; q <= 3; q++) end_abort(q);
        end
        hold_land = 1'b0;
        check_pools("abort_multi");
    endtask

    // Lookups of one row from an aborting and a running queue
    //
    // Lookup A of queue 1 (lane 0) and lookup B of queue 0 (lane 1) take the
    // same row, B exactly gap cycles behind A, with lookups of other rows on
    // lane 2 in between. Every orphan read is dropped here, so a lookup of a
    // running queue that joins an orphan is handed a row that was never read.
    int orphan_alloc_meets = 0;
    int orphan_wait_meets = 0;
    int orphan_mark_meets = 0;
    int stale_alloc_meets = 0;

    wire [`LG_QUEUE_W-1:0] t2_queue = dut.s2_job[`LG_JOB_W-1:1];
    wire t2_same_key = dut.s2_valid && (dut.s2_key == dut.s3_key_reg);
    wire [NE-1:0] orphan_now;
    for (genvar g = 0; g < NE; g++) begin : g_orphan_now
        assign orphan_now[g] = dut.u_entries.g_entry[g].orphan_hit;
    end

    always @(posedge clk) begin
        if (rst_n && dut.alloc_valid && t2_same_key && !abort_active[t2_queue]) begin
            if (dut.alloc_orphan && dut.alloc_wait) orphan_wait_meets++;
            else if (dut.alloc_orphan) orphan_alloc_meets++;
            if (dut.s3_stale_reg && !dut.s2_stale) stale_alloc_meets++;
        end
        if (rst_n && dut.s2_valid && !abort_active[t2_queue]) begin
            for (int w = 0; w < 4; w++) begin
                if (orphan_now[{dut.s2_bucket, 2'(w)}]) orphan_mark_meets++;
            end
        end
    end

    task automatic queue_pair(longint row, int gap, output int a, output int b);
        queue_gather(0, 7, 0, row, 2);
        a = issue_q[issue_q.size()-1].waiter;
        for (int k = 1; k < gap; k++) queue_gather(2, 7, 0, row + 64'h10_0000 + longint'(k) * 8191, 2);
        queue_gather(1, 7, 0, row, 2);
        b = issue_q[issue_q.size()-1].waiter;
    endtask

    // Abort queue 1 d cycles after the take of lookup a
    task automatic abort_after_take(int a, int d);
        while (!wt[a].issued) @(posedge clk);
        while (cycle < wt[a].t_accept + d - 1) @(posedge clk);
        abort_queues(16'h0002);
    endtask

    task automatic expect_served(string what, int b);
        checks++;
        if (!wt[b].walked || wt[b].dropped) begin
            fail($sformatf("%s: lookup %0d of running queue 0 walked %0d, dropped %0d", what, b, wt[b].walked,
                           wt[b].dropped));
        end
    endtask

    task automatic orphan_merge_setup();
        rq_ready_pct = 100;
        wk_ready_pct = 100;
        orphan_drop_pct = 100;
        lat_min = 10;
        lat_max = 20;
        lane_queue[0] = 1;
        lane_queue[1] = 0;
        lane_queue[2] = 0;
    endtask

    // The abort reaches A anywhere from its take to a few cycles past its T3
    // commit while B is one cycle behind. An abort before the commit makes A
    // allocate an orphan as B stands in T2.
    task automatic test_orphan_merge_alloc();
        int a;
        int b;
        orphan_merge_setup();
        for (int d = 0; d <= 7; d++) begin
            for (int rep = 0; rep < 3; rep++) begin
                queue_pair(64'hD000 + longint'(d * 4 + rep) * 3, 1, a, b);
                abort_after_take(a, d);
                drain("orphan_merge_alloc");
                end_abort(1);
                expect_served("orphan_merge_alloc", b);
            end
        end
        checks++;
        $display("orphan_merge_alloc: %0d orphan allocations with a running lookup of the row in T2", orphan_alloc_meets);
        if (orphan_alloc_meets == 0) fail("no orphan allocation met a running lookup of its row in T2");
        check_pools("orphan_merge_alloc");
    endtask

    // B is two to four cycles behind A, so the abort can make A's entry an
    // orphan while B is in T2 and still unlinked.
    task automatic test_orphan_merge_mark();
        int a;
        int b;
        orphan_merge_setup();
        for (int gap = 2; gap <= 4; gap++) begin
            for (int d = 3; d <= 10; d++) begin
                for (int rep = 0; rep < 2; rep++) begin
                    queue_pair(64'hD800 + longint'((gap * 16 + d) * 2 + rep) * 3, gap, a, b);
                    abort_after_take(a, d);
                    drain("orphan_merge_mark");
                    end_abort(1);
                    expect_served("orphan_merge_mark", b);
                end
            end
        end
        checks++;
        $display("orphan_merge_mark: %0d abort marks of an entry in the bucket of a running lookup in T2",
                 orphan_mark_meets);
        if (orphan_mark_meets == 0) fail("no abort marked an entry in the bucket of a running lookup in T2");
        check_pools("orphan_merge_mark");
    endtask

    // Update slot 2 of queue 2 holds the row, so A allocates WAIT_WRITE, as
    // an orphan when the abort came first, while B is one or two cycles
    // behind. B must wait in an entry of its own and read the written row.
    task automatic test_orphan_merge_wait();
        int     a;
        int     b;
        longint row;
        orphan_merge_setup();
        for (int gap = 1; gap <= 2; gap++) begin
            for (int d = 0; d <= 7; d++) begin
                row = 64'hE000 + longint'(gap * 16 + d) * 5;
                hold_write = 1'b1;
                queue_update(2, 2, 7, 0, row, 2);
                while (us_state[2] != U_HAVE) @(posedge clk);
                queue_pair(row, gap, a, b);
                abort_after_take(a, d);
                wait_cycles(20);
                hold_write = 1'b0;
                drain("orphan_merge_wait");
                end_abort(1);
                expect_served("orphan_merge_wait", b);
            end
        end
        checks++;
        $display("orphan_merge_wait: %0d WAIT_WRITE orphan allocations with a running lookup of the row in T2",
                 orphan_wait_meets);
        if (orphan_wait_meets == 0) fail("no WAIT_WRITE orphan allocation met a running lookup of its row in T2");
        if (writes_done == 0) fail("no update wrote its row");
        check_pools("orphan_merge_wait");
    endtask

    // The same alignment with an invalidate of the row's table slot in place
    // of the abort, sent with A's take (offset 0) or up to seven cycles
    // later. A lookup taken after the invalidate never shares the fetch of
    // one taken at or before it.
    task automatic test_orphan_merge_inv();
        int     a;
        int     b;
        longint row;
        longint t_mark;
        orphan_merge_setup();
        for (int d = 0; d <= 7; d++) begin
            for (int rep = 0; rep < 3; rep++) begin
                row = 64'hF000 + longint'(d * 4 + rep) * 3;
                queue_gather(0, 8, 1, row, 2);
                a = issue_q[issue_q.size()-1].waiter;
                queue_gather(1, 8, 1, row, 2);
                b = issue_q[issue_q.size()-1].waiter;
                if (d == 0) begin
                    inv_with_table = 8;
                    inv_with_slot  = 1;
                    inv_with       = a;
                    while (inv_with >= 0) @(posedge clk);
                    t_mark = inv_with_cycle;
                end else begin
                    while (!wt[a].issued) @(posedge clk);
                    while (cycle < wt[a].t_accept + d - 1) @(posedge clk);
                    @(negedge clk);
                    inv_valid     = 1'b1;
                    inv_table     = 8;
                    inv_slot_mask = 2'b10;
                    t_mark        = cycle + 1;
                end
                t_inv[8][1] = t_mark;
                drain("orphan_merge_inv");
                expect_served("orphan_merge_inv", b);
                checks++;
                if (wt[a].t_accept <= t_mark && wt[b].t_accept > t_mark && wt[a].entry == wt[b].entry
                    && wt[a].fetch_t_rq == wt[b].fetch_t_rq) begin
                    fail($sformatf("offset %0d: lookup taken after an invalidate shares the fetch of one taken before it",
                                   d));
                end
            end
        end
        t_inv[8][1] = 0;
        checks++;
        $display("orphan_merge_inv: %0d invalidated allocations with a later lookup of the row in T2", stale_alloc_meets);
        if (stale_alloc_meets == 0) fail("no invalidated allocation met a later lookup of its row in T2");
        check_pools("orphan_merge_inv");
    endtask

    task automatic finish_test();
        int passed;
        int failed;
        $display("checks: %0d, lookups: %0d, walked: %0d, fetches: %0d, writes: %0d, cancels: %0d",
                 checks, issued_count, wk_count, rq_count, writes_done, cancels_done);
        failed = (errors != 0) ? 1 : 0;
        passed = 1 - failed;
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    endtask

    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "random";
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        for (int i = 0; i < NUM_WAITERS; i++) wt[i].busy = 1'b0;
        for (int i = 0; i < NE; i++) begin
            inc[i].valid = 1'b0;
            land_allowed[i] = 1'b1;
        end
        for (int i = 0; i < 512; i++) chunk_owner[i] = -1;
        for (int l = 0; l < 8; l++) begin
            lane_queue[l] = l % 4;
            lane_drain[l] = 1'b0;
            lane_bank[l] = 1'b0;
            lane_next[l] = 0;
        end
        for (int s = 0; s < 8; s++) begin
            us_state[s] = U_IDLE;
            haz_held[s] = 1'b0;
            haz_key_of[s] = 0;
            us_queue[s] = 15;
            t_release[s] = -1;
            release_at[s] = -1;
            retake[s] = 1'b0;
        end
        for (int q = 0; q < 16; q++) queue_aborted[q] = 1'b0;
        for (int t = 0; t < 64; t++) begin
            t_inv[t][0] = 0;
            t_inv[t][1] = 0;
        end
        repeat (4) @(posedge clk);
        rst_n = 1'b1;
        while (!trk_init_done) @(posedge clk);

        // Every job slot admitted with the cache enabled
        for (int j = 0; j < `LG_NUM_JOBS; j++) begin
            jctx_valid <= 1'b1;
            jctx_job   <= j[`LG_JOB_W-1:0];
            jctx_cache <= 1'b1;
            @(posedge clk);
            job_valid[j] <= 1'b1;
        end
        jctx_valid <= 1'b0;
        @(posedge clk);

        case (test_name)
            "random":        test_random();
            "bucket":        test_bucket();
            "landmerge":     test_landmerge();
            "full512":       test_full512();
            "hazard":        test_hazard();
            "take_race":     test_take_race();
            "release_stall": test_release_stall();
            "abort":         test_abort();
            "cancel":        test_cancel();
            "wait_orphan":   test_wait_orphan();
            "take_merge":    test_take_merge();
            "back_to_back":  test_back_to_back();
            "invalidate":    test_invalidate();
            "inv_pipe":      test_inv_pipe();
            "cache_ctx":     test_cache_ctx();
            "watermark":     test_watermark();
            "rate":          test_rate();
            "reset":         test_reset();
            "abort_release": test_abort_release();
            "wait_shared":   test_wait_shared();
            "haz_gap":       test_haz_gap();
            "landfree":      test_landfree();
            "hot":           test_hot();
            "abort_multi":   test_abort_multi();
            "progress":      test_progress();
            "orphan_merge_alloc": test_orphan_merge_alloc();
            "orphan_merge_mark":  test_orphan_merge_mark();
            "orphan_merge_wait":  test_orphan_merge_wait();
            "orphan_merge_inv":   test_orphan_merge_inv();
            default: fail($sformatf("unknown test %s", test_name));
        endcase
        finish_test();
    end

endmodule
