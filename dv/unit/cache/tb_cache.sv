`include "lg_defines.vh"

// lg_cache unit testbench. The testbench plays the tracker (requests, entry
// flags), lg_fetch and the memory (versioned rows, two ports, SLVERR on chosen
// rows), lg_assemble (landing reports), lg_reconf (range invalidation) and
// lg_update (single-line invalidation). Every copied beat is checked against
// the row memory at a version the lookup may see.
module tb_cache;

    string  test_name;
    int     seed;
    int     fq_ready_pct = 90;
    int     lc_ready_pct = 90;
    int     drop_ready_pct = 90;
    int     lat_min = 20;
    int     lat_max = 80;
    bit     merge_on = 1'b1;
    longint max_cycles = 400000;

    bit     clk = 1'b0;
    bit     rst_n = 1'b0;
    longint cycle = 0;
    int     errors = 0;
    longint checks = 0;

    always #5 clk = ~clk;

    // DUT ports
    logic                              cinv_valid = 1'b0;
    wire                               cinv_ready;
    logic [       `LG_TABLE_W-1:0]     cinv_table = '0;
    logic [                   1:0]     cinv_slot_mask = '0;
    logic [         `LG_ROW_W-1:0]     cinv_first = '0;
    logic [        `LG_ROWS_W-1:0]     cinv_count = '0;
    wire                               cinv_done;
    logic                              rq_valid = 1'b0;
    wire                               rq_ready;
    logic [       `LG_ENTRY_W-1:0]     rq_entry = '0;
    logic [       `LG_TABLE_W-1:0]     rq_table = '0;
    logic                              rq_gen_slot = 1'b0;
    logic [         `LG_ROW_W-1:0]     rq_row = '0;
    logic [       `LG_CHUNK_W-1:0]     rq_chunk = '0;
    logic [       `LG_BEATS_W-1:0]     rq_beats = '0;
    logic                              rq_fill = 1'b0;
    wire                               fq_valid;
    logic                              fq_ready = 1'b0;
    wire  [       `LG_ENTRY_W-1:0]     fq_entry;
    wire  [       `LG_TABLE_W-1:0]     fq_table;
    wire                               fq_gen_slot;
    wire  [         `LG_ROW_W-1:0]     fq_row;
    wire  [       `LG_CHUNK_W-1:0]     fq_chunk;
    wire  [       `LG_BEATS_W-1:0]     fq_beats;
    wire                               fq_drop_valid;
    logic                              fq_drop_ready = 1'b0;
    wire  [       `LG_ENTRY_W-1:0]     fq_drop_entry;
    wire  [       `LG_BEATS_W-1:0]     fq_drop_beats;
    logic [   `LG_NUM_ENTRIES-1:0]     entry_orphan = '0;
    logic [   `LG_NUM_ENTRIES-1:0]     entry_nofill = '1;
    logic                              l_valid         [0:1];
    logic [       `LG_ENTRY_W-1:0]     l_entry         [0:1];
    logic [   `LG_LAND_ADDR_W-1:0]     l_addr          [0:1];
    logic [        `LG_DATA_W-1:0]     l_data          [0:1];
    logic [                   1:0]     l_resp          [0:1];
    logic [       `LG_BEATS_W-1:0]     l_beats         [0:1];
    wire                               lc_valid;
    logic                              lc_ready = 1'b0;
    wire  [       `LG_ENTRY_W-1:0]     lc_entry;
    wire  [   `LG_LAND_ADDR_W-1:0]     lc_addr;
    wire                               lc_pair;
    wire  [      2*`LG_DATA_W-1:0]     lc_data;
    wire  [                   1:0]     lc_resp;
    wire  [       `LG_BEATS_W-1:0]     lc_beats;
    logic                              ld_valid = 1'b0;
    logic [       `LG_ENTRY_W-1:0]     ld_entry = '0;
    logic                              ld_error = 1'b0;
    logic [                   1:0]     ld_resp = '0;
    logic                              uinv_valid = 1'b0;
    wire                               uinv_ready;
    logic [       `LG_TABLE_W-1:0]     uinv_table = '0;
    logic                              uinv_slot = 1'b0;
    logic [         `LG_ROW_W-1:0]     uinv_row = '0;

    initial begin
        for (int p = 0; p < 2; p++) begin
            l_valid[p] = 1'b0;
            l_entry[p] = '0;
            l_addr[p]  = '0;
            l_data[p]  = '0;
            l_resp[p]  = '0;
            l_beats[p] = '0;
        end
    end

    lg_cache u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .cinv_valid    (cinv_valid),
        .cinv_ready    (cinv_ready),
        .cinv_table    (cinv_table),
        .cinv_slot_mask(cinv_slot_mask),
        .cinv_first    (cinv_first),
        .cinv_count    (cinv_count),
        .cinv_done     (cinv_done),
        .rq_valid      (rq_valid),
        .rq_ready      (rq_ready),
        .rq_entry      (rq_entry),
        .rq_table      (rq_table),
        .rq_gen_slot   (rq_gen_slot),
        .rq_row        (rq_row),
        .rq_chunk      (rq_chunk),
        .rq_beats      (rq_beats),
        .rq_fill       (rq_fill),
        .fq_valid      (fq_valid),
        .fq_ready      (fq_ready),
        .fq_entry      (fq_entry),
        .fq_table      (fq_table),
        .fq_gen_slot   (fq_gen_slot),
        .fq_row        (fq_row),
        .fq_chunk      (fq_chunk),
        .fq_beats      (fq_beats),
        .fq_drop_valid (fq_drop_valid),
        .fq_drop_ready (fq_drop_ready),
        .fq_drop_entry (fq_drop_entry),
        .fq_drop_beats (fq_drop_beats),
        .entry_orphan  (entry_orphan),
        .entry_nofill  (entry_nofill),
        .l0_valid      (l_valid[0]),
        .l0_entry      (l_entry[0]),
        .l0_addr       (l_addr[0]),
        .l0_data       (l_data[0]),
        .l0_resp       (l_resp[0]),
        .l0_beats      (l_beats[0]),
        .l1_valid      (l_valid[1]),
        .l1_entry      (l_entry[1]),
        .l1_addr       (l_addr[1]),
        .l1_data       (l_data[1]),
        .l1_resp       (l_resp[1]),
        .l1_beats      (l_beats[1]),
        .lc_valid      (lc_valid),
        .lc_ready      (lc_ready),
        .lc_entry      (lc_entry),
        .lc_addr       (lc_addr),
        .lc_pair       (lc_pair),
        .lc_data       (lc_data),
        .lc_resp       (lc_resp),
        .lc_beats      (lc_beats),
        .ld_valid      (ld_valid),
        .ld_entry      (ld_entry),
        .ld_error      (ld_error),
        .ld_resp       (ld_resp),
        .uinv_valid    (uinv_valid),
        .uinv_ready    (uinv_ready),
        .uinv_table    (uinv_table),
        .uinv_slot     (uinv_slot),
        .uinv_row      (uinv_row)
    );


    // ------------------------------------------------------------------
    // Row memory: a row's contents are a hash of its key, beat and version

    typedef longint unsigned key_t;

    function automatic key_t make_key(int table_id, bit slot, longint row);
        return (key_t'(table_id) << 33) | (key_t'(slot) << 32) | key_t'(row[31:0]);
    endfunction

    function automatic logic [31:0] mix(logic [31:0] x);
        x = x ^ (x >> 16);
        x = x * 32'h7feb352d;
        x = x ^ (x >> 15);
        x = x * 32'h846ca68b;
        x = x ^ (x >> 16);
        return x;
    endfunction

    function automatic logic [`LG_DATA_W-1:0] row_beat(key_t key, int k, int version);
        logic [`LG_DATA_W-1:0] d;
        logic [31:0] base = mix(key[31:0] ^ mix({key[38:32], 25'd0} ^ 32'h9e3779b9)) ^ mix(32'(k * 131 + version * 7919));
        for (int i = 0; i < 16; i++) begin
            d[i*32+:32] = mix(base + 32'(i));
        end
        return d;
    endfunction

    // Invalidations and writes move a row's version. Commands and update
    // writes count once they have finished for the committed version.
    typedef struct {
        int     table_id;
        bit [1:0] mask;
        longint first;
        longint count;
        bit     done;
    } inv_rec_t;

    inv_rec_t inv_log[$];
    int       write_now[key_t];
    int       write_done[key_t];

    function automatic int version_of(key_t key, bit committed);
        int v = 0;
        int t = int'(key >> 33);
        bit s = key[32];
        longint row = longint'(key[31:0]);
        foreach (inv_log[i]) begin
            if ((!committed || inv_log[i].done) && (inv_log[i].table_id == t) && inv_log[i].mask[s]
                && (row >= inv_log[i].first) && (row < inv_log[i].first + inv_log[i].count)) begin
                v++;
            end
        end
        if (committed) begin
            if (write_done.exists(key)) v += write_done[key];
        end else begin
            if (write_now.exists(key)) v += write_now[key];
        end
        return v;
    endfunction

    // Rows that answer with SLVERR on their next read
    int err_next[key_t];

    // Beats of a key: most tables use 1 to 8 beats, table 9 has nine-beat rows,
    // table 10 eight-beat rows and table 11 one-beat rows
    function automatic int beats_of(key_t key);
        int t = int'(key >> 33);
        if (t == 9) return 9;
        if (t == 10) return 8;
        if (t == 11) return 1;
        return 1 + int'(mix(key[31:0] ^ 32'h55) % 8);
    endfunction

    // ------------------------------------------------------------------
    // Tracker entries

    typedef enum int {
        E_FREE,
        E_ISSUED,
        E_WAIT,
        E_LANDING,
        E_LANDED
    } est_t;

    typedef struct {
        est_t   state;
        int     id;
        key_t   key;
        int     chunk;
        int     beats;
        bit     fill;
        int     min_ok;
        int     src;
        int     got;
        bit [15:0] seen;
        bit     err;
        longint free_at;
    } ent_t;

    ent_t ents[`LG_NUM_ENTRIES];

    // Results per issued lookup: 0 none, 1 fetched, 2 copied, 3 merged,
    // 4 dropped as an orphan ahead of lg_fetch
    int     res_src[int];
    bit     res_done[int];
    int     res_entry[int];
    int     next_id = 0;
    int     lookups_q = 0;
    int     hits_q = 0;
    longint copy_transfers = 0;
    longint copy_beats = 0;
    longint fill_beats = 0;
    longint fill_full = 0;

    // Fill beats offered to the bank write queues, and those that found
    // their queue full and failed the fill
    always @(posedge clk) begin
        if (rst_n) begin
            if (u_dut.u_fill.g_port[0].beat_valid_reg) fill_beats++;
            if (u_dut.u_fill.g_port[1].beat_valid_reg) fill_beats++;
            if (u_dut.u_fill.g_port[0].beat_valid_reg && u_dut.u_fill.g_port[0].beat_ok_reg && !u_dut.u_fill.wq_ready[0])
                fill_full++;
            if (u_dut.u_fill.g_port[1].beat_valid_reg && u_dut.u_fill.g_port[1].beat_ok_reg && !u_dut.u_fill.wq_ready[1])
                fill_full++;
        end
    end

    typedef struct {
        int   id;
        key_t key;
        bit   fill;
    } stim_t;

    stim_t stim[$];
    key_t  blocked[key_t];
    int    cur_e = -1;

    // Memory bursts per port
    typedef struct {
        int     e;
        int     k;
        int     last;
        longint ready;
        int     version;
        int     err_k;
    } burst_t;

    burst_t bursts[2][$];

    typedef struct {
        int     e;
        longint at;
    } ld_t;

    ld_t ld_q[$];

    function automatic void error(string msg);
        errors++;
        if (errors <= 20) begin
            $display("ERROR cycle %0d: %s", cycle, msg);
        end
    endfunction

    function automatic int issue(int table_id, bit slot, longint row, bit fill = 1'b1);
        stim_t s;
        s.id   = next_id++;
        s.key  = make_key(table_id, slot, row);
        s.fill = fill;
        res_src[s.id]  = 0;
        res_done[s.id] = 1'b0;
        stim.push_back(s);
        return s.id;
    endfunction

    int merged_q = 0;
    int dropped_q = 0;

    function automatic int open_entry(key_t key);
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            if ((ents[e].state == E_ISSUED || ents[e].state == E_WAIT) && ents[e].key == key && !entry_nofill[e]
                && ents[e].fill) return e;
        end
        return -1;
    endfunction

    function automatic int find_free();
        int start = $urandom_range(0, `LG_NUM_ENTRIES - 1);
        for (int i = 0; i < `LG_NUM_ENTRIES; i++) begin
            int e = (start + i) % `LG_NUM_ENTRIES;
            if (ents[e].state == E_FREE) return e;
        end
        return -1;
    endfunction

    function automatic void land_beat(int e);
        ents[e].got++;
        if (ents[e].got == ents[e].beats) begin
            ld_t l;
            l.e  = e;
            l.at = cycle + $urandom_range(3, 6);
            ld_q.push_back(l);
            ents[e].state = E_LANDING;
        end
    endfunction

    // ------------------------------------------------------------------
    // Cycle loop

    always @(posedge clk) begin
        if (rst_n) begin
            cycle++;

            // Request accepted
            if (rq_valid && rq_ready) begin
                ents[cur_e].state = E_WAIT;
                rq_valid <= 1'b0;
                cur_e = -1;
            end

            // Fetch request: read the row now, return it later on one or
            // both ports
            if (fq_valid && fq_ready) begin
                automatic int e = fq_entry;
                checks++;
                if (ents[e].state != E_WAIT || ents[e].src != 0) begin
                    error($sformatf("fetch request of entry %0d in state %0d source %0d", e, ents[e].state, ents[e].src));
                end else if ((fq_table != 6'(ents[e].key >> 33)) || (fq_gen_slot != ents[e].key[32])
                             || (fq_row != ents[e].key[31:0]) || (fq_chunk != ents[e].chunk)
                             || (fq_beats != ents[e].beats)) begin
                    error($sformatf("fetch request of entry %0d carries the wrong key, chunk or beats", e));
                end else begin
                    burst_t b;
                    automatic int split = $urandom_range(0, ents[e].beats);
                    automatic int p = $urandom_range(0, 1);
                    ents[e].src = 1;
                    res_src[ents[e].id] = 1;
                    b.e       = e;
                    b.version = version_of(ents[e].key, 1'b0);
                    b.ready   = cycle + $urandom_range(lat_min, lat_max);
                    b.err_k   = -1;
                    if (err_next.exists(ents[e].key)) begin
                        b.err_k = $urandom_range(0, ents[e].beats - 1);
                        err_next.delete(ents[e].key);
                    end
                    if (split > 0) begin
                        b.k    = 0;
                        b.last = split - 1;
                        bursts[p].push_back(b);
                    end
                    if (split < ents[e].beats) begin
                        b.k     = split;
                        b.last  = ents[e].beats - 1;
                        b.ready = b.ready + $urandom_range(0, 10);
                        bursts[1-p].push_back(b);
                    end
                end
            end

            // Orphan request dropped ahead of lg_fetch: lg_assemble counts
            // its beats as landed
            if (fq_drop_valid && fq_drop_ready) begin
                automatic int e = fq_drop_entry;
                checks++;
                if (ents[e].state != E_WAIT || ents[e].src != 0) begin
                    error($sformatf("drop of entry %0d in state %0d source %0d", e, ents[e].state, ents[e].src));
                end else if (!entry_orphan[e]) begin
                    error($sformatf("drop of entry %0d that is no orphan", e));
                end else if (fq_drop_beats != ents[e].beats) begin
                    error($sformatf("drop of entry %0d with %0d beats, expected %0d", e, fq_drop_beats, ents[e].beats));
                end else begin
                    ents[e].src = 4;
                    res_src[ents[e].id] = 4;
                    dropped_q++;
                    ents[e].got = ents[e].beats - 1;
                    land_beat(e);
                end
            end

            // Copy transfer: check place and data of each beat against the
            // row memory
            if (lc_valid && lc_ready) begin
                automatic int e = lc_entry;
                automatic int first = (int'(lc_addr) - 2 * ents[e].chunk + 1024) % 1024;
                automatic int count = lc_pair ? 2 : 1;
                copy_transfers++;
                copy_beats += count;
                for (int j = 0; j < count; j++) begin
                    automatic int k = first + j;
                    automatic logic [`LG_DATA_W-1:0] data = lc_data[j*`LG_DATA_W+:`LG_DATA_W];
                    checks++;
                    if (ents[e].state != E_WAIT || ents[e].src == 1) begin
                        error($sformatf("copy beat of entry %0d in state %0d source %0d", e, ents[e].state, ents[e].src));
                    end else if (!ents[e].fill) begin
                        error($sformatf("copy beat of entry %0d that does not qualify", e));
                    end else if (k >= ents[e].beats || ents[e].seen[k]) begin
                        error($sformatf("copy beat of entry %0d at landing address %0d (beat %0d) out of place or repeated",
                                        e, lc_addr, k));
                    end else if (lc_beats != ents[e].beats || lc_resp != 2'b00) begin
                        error($sformatf("copy beat of entry %0d with beats %0d response %0d", e, lc_beats, lc_resp));
                    end else begin
                        automatic bit ok = 1'b0;
                        automatic int top = version_of(ents[e].key, 1'b0);
                        for (int v = ents[e].min_ok; v <= top; v++) begin
                            if (data == row_beat(ents[e].key, k, v)) ok = 1'b1;
                        end
                        if (!ok) begin
                            error($sformatf("copy of entry %0d key %0h beat %0d: data matches no version from %0d to %0d",
                                            e, ents[e].key, k, ents[e].min_ok, top));
                        end
                        ents[e].seen[k] = 1'b1;
                        if (ents[e].src == 0) begin
                            ents[e].src = 2;
                            res_src[ents[e].id] = 2;
                            hits_q++;
                        end
                        land_beat(e);
                    end
                end
            end

            // Port beats
            for (int p = 0; p < 2; p++) begin
                automatic int pick = -1;
                l_valid[p] <= 1'b0;
                foreach (bursts[p][i]) begin
                    if (pick < 0 && bursts[p][i].ready <= cycle && $urandom_range(0, 3) != 0) pick = i;
                end
                if (pick >= 0) begin
                    automatic burst_t b = bursts[p][pick];
                    automatic int e = b.e;
                    l_valid[p] <= 1'b1;
                    l_entry[p] <= e;
                    l_addr[p]  <= (2 * ents[e].chunk + b.k) % 1024;
                    l_beats[p] <= ents[e].beats;
                    l_data[p]  <= row_beat(ents[e].key, b.k, b.version);
                    l_resp[p]  <= (b.k == b.err_k) ? 2'b10 : 2'b00;
                    if (b.k == b.err_k) ents[e].err = 1'b1;
                    land_beat(e);
                    if (b.k == b.last) begin
                        bursts[p].delete(pick);
                    end else begin
                        bursts[p][pick].k = b.k + 1;
                    end
                end
            end

            // Landing reports
            ld_valid <= 1'b0;
            if (ld_q.size() > 0 && ld_q[0].at <= cycle) begin
                automatic int e = ld_q[0].e;
                ld_q.pop_front();
                ld_valid <= 1'b1;
                ld_entry <= e;
                ld_error <= ents[e].err;
                ld_resp  <= ents[e].err ? 2'b10 : 2'b00;
                ents[e].state   = E_LANDED;
                ents[e].free_at = cycle + $urandom_range(2, 30);
                res_done[ents[e].id] = 1'b1;
            end

            // Entries free some time after landing
            for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
                if (ents[e].state == E_LANDED && ents[e].free_at <= cycle) begin
                    ents[e].state = E_FREE;
                    entry_orphan[e] <= 1'b0;
                end
            end

            // Next request. As in the tracker, a lookup of a row whose entry
            // is still open merges into it and sends no request.
            if (cur_e < 0 && stim.size() > 0 && !blocked.exists(stim[0].key) && merge_on
                && open_entry(stim[0].key) >= 0) begin
                automatic stim_t s = stim.pop_front();
                automatic int m = open_entry(s.key);
                res_src[s.id] = 3;
                res_entry[s.id] = m;
                merged_q++;
            end else if (cur_e < 0 && stim.size() > 0 && !blocked.exists(stim[0].key)) begin
                automatic int e = find_free();
                if (e >= 0) begin
                    automatic stim_t s = stim.pop_front();
                    ents[e].state  = E_ISSUED;
                    ents[e].id     = s.id;
                    ents[e].key    = s.key;
                    ents[e].chunk  = $urandom_range(0, `LG_NUM_CHUNKS - 1);
                    ents[e].beats  = beats_of(s.key);
                    ents[e].fill   = s.fill;
                    ents[e].min_ok = version_of(s.key, 1'b1);
                    ents[e].src    = 0;
                    ents[e].got    = 0;
                    ents[e].seen   = '0;
                    ents[e].err    = 1'b0;
                    res_entry[s.id] = e;
                    if (s.fill) lookups_q++;
                    cur_e = e;
                    rq_valid    <= 1'b1;
                    rq_entry    <= e;
                    rq_table    <= 6'(s.key >> 33);
                    rq_gen_slot <= s.key[32];
                    rq_row      <= s.key[31:0];
                    rq_chunk    <= 9'(ents[e].chunk);
                    rq_beats    <= 7'(ents[e].beats);
                    rq_fill     <= s.fill;
                    entry_nofill[e] <= !s.fill;
                    entry_orphan[e] <= 1'b0;
                end
            end

            fq_ready <= ($urandom_range(0, 99) < fq_ready_pct);
            lc_ready <= ($urandom_range(0, 99) < lc_ready_pct);
            fq_drop_ready <= ($urandom_range(0, 99) < drop_ready_pct);

            if (cycle > max_cycles) begin
                error("watchdog: cycle limit reached");
                finish_test();
            end
        end
    end

    // ------------------------------------------------------------------
    // Test helpers

    task automatic wait_cycles(int n);
        repeat (n) @(posedge clk);
    endtask

    function automatic bit all_done();
        if (stim.size() != 0 || cur_e >= 0) return 1'b0;
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            if (ents[e].state != E_FREE && ents[e].state != E_LANDED) return 1'b0;
        end
        return 1'b1;
    endfunction

    task automatic drain();
        while (!all_done()) @(posedge clk);
        wait_cycles(60);
    endtask

    task automatic wait_id(int id);
        while (!res_done[id] && res_src[id] != 3) @(posedge clk);
        while (res_src[id] == 3 && ents[res_entry[id]].state != E_LANDED && ents[res_entry[id]].state != E_FREE) begin
            @(posedge clk);
        end
    endtask

    function automatic void expect_src(int id, int src, string what);
        checks++;
        if (res_src[id] != src) begin
            error($sformatf("%s: lookup %0d was %s, expected %s", what, id, res_src[id] == 2 ? "a hit" : "a miss",
                            src == 2 ? "a hit" : "a miss"));
        end
    endfunction

    // Range invalidation as lg_reconf runs it: the memory changes, every
    // entry of the table is marked no-fill, and the sweep is requested.
    task automatic range_inv(int table_id, bit [1:0] mask, longint first, longint count);
        inv_rec_t r;
        int idx;
        r.table_id = table_id;
        r.mask     = mask;
        r.first    = first;
        r.count    = count;
        r.done     = 1'b0;
        inv_log.push_back(r);
        idx = inv_log.size() - 1;
        @(posedge clk);
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            if (ents[e].state != E_FREE && int'(ents[e].key >> 33) == table_id && mask[ents[e].key[32]]) begin
                entry_nofill[e] <= 1'b1;
            end
        end
        cinv_valid     <= 1'b1;
        cinv_table     <= 6'(table_id);
        cinv_slot_mask <= mask;
        cinv_first     <= 32'(first);
        cinv_count     <= 33'(count);
        @(posedge clk);
        while (!cinv_ready) @(posedge clk);
        cinv_valid <= 1'b0;
        while (!cinv_done) @(posedge clk);
        inv_log[idx].done = 1'b1;
    endtask

    // Update of one row as lg_update runs it: the hazard take marks the
    // row's entries no-fill and holds new lookups, the write follows once
    // they have landed, then the line is invalidated and the hazard released.
    task automatic update_row(int table_id, bit slot, longint row, int gap_min = 5, int gap_max = 30);
        key_t key = make_key(table_id, slot, row);
        bit busy;
        @(posedge clk);
        blocked[key] = 1'b1;
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            if (ents[e].state != E_FREE && ents[e].key == key) entry_nofill[e] <= 1'b1;
        end
        do begin
            @(posedge clk);
            busy = 1'b0;
            for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
                if (ents[e].key == key && (ents[e].state == E_WAIT || ents[e].state == E_ISSUED
                                           || ents[e].state == E_LANDING)) busy = 1'b1;
            end
        end while (busy);
        write_now[key] = (write_now.exists(key) ? write_now[key] : 0) + 1;
        wait_cycles($urandom_range(gap_min, gap_max));
        uinv_valid <= 1'b1;
        uinv_table <= 6'(table_id);
        uinv_slot  <= slot;
        uinv_row   <= 32'(row);
        @(posedge clk);
        while (!uinv_ready) @(posedge clk);
        uinv_valid <= 1'b0;
        write_done[key] = write_now[key];
        blocked.delete(key);
    endtask

    // The set a key maps to, as documented for the cache
    function automatic int set_of(int table_id, bit slot, longint row);
        logic [6:0] s = row[6:0] ^ row[13:7] ^ {slot, 6'(table_id)};
        return int'(s);
    endfunction

    function automatic longint row_in_set(int table_id, bit slot, int set, int nth);
        int found = 0;
        for (longint r = 0; r < 1000000; r++) begin
            if (set_of(table_id, slot, r) == set) begin
                if (found == nth) return r;
                found++;
            end
        end
        return -1;
    endfunction

    // Skewed row choice: most lookups fall on a few hundred rows
    function automatic longint skewed_row(int rows);
        real u = real'($urandom_range(0, 1000000)) / 1000000.0;
        return longint'(real'(rows) * u * u * u);
    endfunction

    function automatic logic [31:0] tag_at(int way, int set);
        logic [127:0] row = u_dut.u_tags.g_flops.mem_reg[set];
        return row[way*32+:32];
    endfunction

    // Cache state left behind
    task automatic check_idle();
        for (int set = 0; set < `LG_CACHE_SETS; set++) begin
            for (int a = 0; a < `LG_CACHE_WAYS; a++) begin
                for (int b = a + 1; b < `LG_CACHE_WAYS; b++) begin
                    if (u_dut.valid_reg[set*`LG_CACHE_WAYS+a] && u_dut.valid_reg[set*`LG_CACHE_WAYS+b]
                        && tag_at(a, set) == tag_at(b, set)) begin
                        error($sformatf("ways %0d and %0d of set %0d hold the same row", a, b, set));
                    end
                end
            end
        end
        checks++;
        if (u_dut.pending_reg != '0) error("a line is still fill-pending at the end");
        if (u_dut.u_data.cq_count_reg != 0) error("the copy queue is not empty at the end");
        if (u_dut.u_fill.active_reg != '0) error("an entry still has a fill in progress at the end");
        if (u_dut.u_fill.vq_count_reg != 0) error("the validate queue is not empty at the end");
        if (u_dut.sweep_active_reg || u_dut.uinv_busy_reg) error("an invalidation is still running at the end");
    endtask

    // ------------------------------------------------------------------
    // Tests

    task automatic t_skew();
        int n = 4000;
        for (int i = 0; i < n; i++) begin
            int t = $urandom_range(0, 3);
            if ($urandom_range(0, 9) == 0) begin
                void'(issue(t + 4, $urandom_range(0, 1), $urandom_range(0, 100000), 1'b0));
            end else begin
                void'(issue(t, t[0], skewed_row(3000)));
            end
            if ((i % 50) == 49) wait_cycles($urandom_range(0, 40));
        end
        drain();
        $display("hit rate %0d of %0d qualifying requests (%0.1f %%), %0d lookups merged", hits_q, lookups_q,
                 100.0 * hits_q / lookups_q, merged_q);
    endtask

    // Two misses to one set in flight, then all four ways fill-pending
    task automatic t_same_set();
        int set = $urandom_range(0, 127);
        longint rows[6];
        int id[6];
        lat_min = 150;
        lat_max = 200;
        for (int i = 0; i < 6; i++) rows[i] = row_in_set(1, 1'b0, set, i);
        id[0] = issue(1, 1'b0, rows[0]);
        id[1] = issue(1, 1'b0, rows[1]);
        wait_cycles(20);
        for (int i = 2; i < 5; i++) id[i] = issue(1, 1'b0, rows[i]);
        drain();
        for (int i = 0; i < 5; i++) expect_src(id[i], 1, "first lookups of five rows of one set");
        // Ways went to the first four, the fifth was fetched without a fill
        lat_min = 20;
        lat_max = 80;
        for (int i = 0; i < 4; i++) begin
            id[i] = issue(1, 1'b0, rows[i]);
            wait_id(id[i]);
            expect_src(id[i], 2, "second lookup of a row filled while all ways were pending");
        end
        id[4] = issue(1, 1'b0, rows[4]);
        wait_id(id[4]);
        expect_src(id[4], 1, "second lookup of the row that found all four ways pending");
        drain();
    endtask

    // Rows of one to eight beats at every landing offset, and a nine-beat
    // row that asks to fill
    task automatic t_span();
        int id[$];
        longint rows[$];
        for (int i = 0; i < 40; i++) rows.push_back(longint'($urandom_range(0, 50000)));
        foreach (rows[i]) id.push_back(issue(2, 1'b1, rows[i]));
        void'(issue(9, 1'b0, 77));
        drain();
        foreach (rows[i]) begin
            int j = issue(2, 1'b1, rows[i]);
            wait_id(j);
            // A later row of the list may have taken the way since
            if (res_src[j] == 2) checks++;
        end
        begin
            int j = issue(9, 1'b0, 77);
            wait_id(j);
            expect_src(j, 1, "second lookup of a nine-beat row");
        end
        begin
            int j = issue(10, 1'b0, 5);
            wait_id(j);
            wait_cycles(40);
            j = issue(10, 1'b0, 5);
            wait_id(j);
            expect_src(j, 2, "second lookup of an eight-beat row");
        end
        drain();
    endtask

    // Many hits of one row, then four misses in its set before its copies
    // have finished: the hit's way must not be a victim.
    task automatic t_r24();
        int set = $urandom_range(0, 127);
        longint hot = row_in_set(3, 1'b1, set, 0);
        int id;
        id = issue(3, 1'b1, hot);
        wait_id(id);
        wait_cycles(40);
        lc_ready_pct = 30;
        merge_on = 1'b0;
        for (int i = 0; i < 40; i++) begin
            id = issue(3, 1'b1, hot);
        end
        for (int i = 1; i <= 4; i++) void'(issue(3, 1'b1, row_in_set(3, 1'b1, set, i)));
        drain();
        lc_ready_pct = 90;
        merge_on = 1'b1;
        id = issue(3, 1'b1, hot);
        wait_id(id);
        expect_src(id, 2, "hot row after four misses in its set during its copies");
        drain();
    endtask

    // Range invalidation while lookups and fills of the range are in flight
    task automatic t_inv_range();
        for (int r = 0; r < 64; r++) void'(issue(1, 1'b0, r));
        drain();
        lat_min = 60;
        lat_max = 120;
        fork
            begin
                for (int i = 0; i < 600; i++) begin
                    void'(issue(1, $urandom_range(0, 1), $urandom_range(0, 70)));
                    if (i % 8 == 0) wait_cycles($urandom_range(0, 6));
                end
            end
            begin
                wait_cycles(100);
                range_inv(1, 2'b11, 16, 32);
                wait_cycles($urandom_range(0, 50));
                range_inv(1, 2'b01, 40, 1);
                range_inv(1, 2'b10, 0, 70);
            end
        join
        drain();
        // After the commands every row of the range reads the new contents
        for (int r = 0; r < 70; r++) begin
            int j = issue(1, 1'b0, r);
            wait_id(j);
        end
        drain();
    endtask

    // Fills that land around the start of an invalidation, in the first sets
    // the sweep visits, swept for every cycle offset of the landing
    task automatic t_inv_race();
        lat_min = 40;
        lat_max = 40;
        for (int trial = 0; trial < 48; trial++) begin
            for (int i = 0; i < 3; i++) begin
                void'(issue(1, 1'b0, row_in_set(1, 1'b0, trial % 3, i)));
            end
            wait_cycles(30 + trial / 3);
            range_inv(1, 2'b01, 0, 64'h1_0000_0000);
            drain();
            for (int i = 0; i < 3; i++) begin
                automatic int j = issue(1, 1'b0, row_in_set(1, 1'b0, trial % 3, i));
                wait_id(j);
            end
            drain();
        end
    endtask

    // A define invalidates one slot of a table from row 0 for 2^32 rows
    task automatic t_define();
        int ids[$];
        for (int r = 0; r < 40; r++) begin
            void'(issue(5, 1'b0, r));
            void'(issue(5, 1'b1, r));
        end
        drain();
        fork
            begin
                for (int i = 0; i < 300; i++) void'(issue(5, $urandom_range(0, 1), $urandom_range(0, 39)));
            end
            begin
                wait_cycles(40);
                range_inv(5, 2'b10, 0, 64'h1_0000_0000);
            end
        join
        drain();
        for (int r = 0; r < 40; r++) begin
            int j = issue(5, 1'b0, r);
            wait_id(j);
            // The other slot keeps its lines
            if (r < 8) expect_src(j, 2, "row of the slot that was not defined");
            j = issue(5, 1'b1, r);
            wait_id(j);
        end
        drain();
    endtask

    // Update invalidation, with the row cached and with a fill in flight
    task automatic t_uinv();
        int j;
        for (int r = 0; r < 16; r++) void'(issue(6, 1'b0, r));
        drain();
        for (int r = 0; r < 16; r++) begin
            fork
                begin
                    for (int i = 0; i < 6; i++) void'(issue(6, 1'b0, r));
                end
                update_row(6, 1'b0, r);
            join
        end
        drain();
        for (int r = 0; r < 16; r++) begin
            j = issue(6, 1'b0, r);
            wait_id(j);
        end
        // A fill in flight when the update takes the row
        lat_min = 100;
        lat_max = 150;
        j = issue(6, 1'b0, 100);
        wait_cycles(20);
        update_row(6, 1'b0, 100);
        drain();
        lat_min = 20;
        lat_max = 80;
        j = issue(6, 1'b0, 100);
        wait_id(j);
        drain();
    endtask

    // Fill records that leave in the cycle an update invalidation of their
    // set is in S2. The fill must not validate its line there, because the
    // invalidation clears only the records still queued.
    longint fill_meets_uinv = 0;

    always @(posedge clk) begin
        if (rst_n && u_dut.val_valid && u_dut.val_ok && !u_dut.sweep_busy && u_dut.s2_uinv
            && u_dut.s2_set_reg == u_dut.val_set) begin
            fill_meets_uinv++;
        end
    end

    // Misses keep filling one set while updates of rows of that set
    // invalidate it. Some updated rows are also looked up, so a stale line
    // left behind would be copied and caught by the beat check.
    task automatic t_fill_uinv();
        int set = $urandom_range(0, 127);
        longint rows[48];
        int j;
        bit looking = 1'b1;
        lat_min = 10;
        lat_max = 40;
        for (int i = 0; i < 48; i++) rows[i] = row_in_set(12, 1'b0, set, i);
        fork
            begin
                for (int i = 0; i < 3000; i++) begin
                    void'(issue(12, 1'b0, rows[$urandom_range(0, 39)]));
                    if ((i % 16) == 15) begin
                        while (stim.size() > 8) @(posedge clk);
                    end
                end
                while (stim.size() > 0) @(posedge clk);
                looking = 1'b0;
            end
            // Half the invalidations follow the landing within four cycles,
            // while the row's own fill record may still be queued
            while (looking) begin
                if ($urandom_range(0, 1)) update_row(12, 1'b0, rows[$urandom_range(24, 47)]);
                else update_row(12, 1'b0, rows[$urandom_range(24, 47)], 0, 4);
            end
        join
        drain();

        // Every row once more, now that all writes are done
        for (int i = 0; i < 48; i++) begin
            j = issue(12, 1'b0, rows[i]);
            wait_id(j);
        end
        drain();
        $display("fill records leaving beside an invalidation of their set: %0d", fill_meets_uinv);
        checks++;
        if (fill_meets_uinv == 0) error("no fill record left in the cycle of an update invalidation of its set");
    endtask

    // A fill that gets SLVERR leaves its line invalid
    task automatic t_slverr();
        int j;
        for (int r = 0; r < 8; r++) begin
            err_next[make_key(7, 1'b0, r)] = 1;
            void'(issue(7, 1'b0, r));
        end
        drain();
        for (int r = 0; r < 8; r++) begin
            j = issue(7, 1'b0, r);
            wait_id(j);
            expect_src(j, 1, "lookup after a fill that got SLVERR");
        end
        drain();
        for (int r = 0; r < 8; r++) begin
            j = issue(7, 1'b0, r);
            wait_id(j);
            expect_src(j, 2, "lookup after a good fill");
        end
        drain();
    endtask

    // Hit copies of entries that become orphans still land every beat
    task automatic t_orphan();
        int ids[$];
        for (int r = 0; r < 8; r++) void'(issue(0, 1'b0, r));
        drain();
        lc_ready_pct = 20;
        merge_on = 1'b0;
        for (int i = 0; i < 24; i++) ids.push_back(issue(0, 1'b0, i % 8));
        wait_cycles(20);
        foreach (ids[i]) begin
            if (i % 2 == 0 && res_entry.exists(ids[i])) begin
                int e = res_entry[ids[i]];
                if (ents[e].id == ids[i] && ents[e].state == E_WAIT) begin
                    entry_orphan[e] <= 1'b1;
                    entry_nofill[e] <= 1'b1;
                end
            end
        end
        drain();
        lc_ready_pct = 90;
        // Lookups past the copy backlog may have been fetched instead
        for (int i = 0; i < `LG_CACHE_COPY_BACKLOG; i++) begin
            expect_src(ids[i], 2, "copy of a cached row, orphan or not");
        end
        foreach (ids[i]) begin
            checks++;
            if (res_src[ids[i]] != 1 && res_src[ids[i]] != 2 && !(i % 2 == 0 && res_src[ids[i]] == 4))
                error($sformatf("lookup %0d was never served", ids[i]));
        end
    endtask

    // Lookups of cached rows while the copy output is stalled. One record
    // reads its whole row in pairs into the four transfers that wait on
    // lc_*, so it leaves the copy queue, and a backlog's worth of records
    // stay queued behind it. Which lookups those are depends on timing. Every
    // other lookup is fetched without a fill, so the rows stay cached.
    task automatic t_backlog();
        int n = 12;
        int copies = `LG_CACHE_COPY_BACKLOG + 1;
        int ids[$];
        int stalled[$];
        longint other_row = 9;
        longint limit;
        int j;
        j = issue(10, 1'b0, 3);
        wait_id(j);
        j = issue(10, 1'b0, other_row);
        wait_id(j);
        wait_cycles(40);
        lc_ready_pct = 0;
        merge_on = 1'b0;
        wait_cycles(2);
        for (int i = 0; i < n; i++) ids.push_back(issue(10, 1'b0, 3));
        ids.push_back(issue(10, 1'b0, other_row));
        limit = cycle + 3000;
        while (cycle < limit) begin
            int done = 0;
            foreach (ids[i]) done += res_done[ids[i]];
            if (done == ids.size() - copies) break;
            @(posedge clk);
        end
        foreach (ids[i]) begin
            if (!res_done[ids[i]]) begin
                stalled.push_back(ids[i]);
                checks++;
                if (res_src[ids[i]] != 0) error($sformatf("lookup %0d was served while the copy output was stalled", ids[i]));
            end else begin
                expect_src(ids[i], 1, "lookup of a cached row with the copy backlog full");
            end
        end
        checks++;
        if (stalled.size() != copies) begin
            error($sformatf("%0d lookups waited on the stalled copy output, expected %0d", stalled.size(), copies));
        end
        lc_ready_pct = 90;
        drain();
        foreach (stalled[i]) expect_src(stalled[i], 2, "lookup of a cached row before the copy backlog filled");
        merge_on = 1'b1;
        j = issue(10, 1'b0, 3);
        wait_id(j);
        expect_src(j, 2, "cached row after lookups that were fetched instead of copied");
        j = issue(10, 1'b0, other_row);
        wait_id(j);
        expect_src(j, 2, "cached row after a lookup that was fetched instead of copied");
        drain();
    endtask

    // Lookups of cached eight-beat rows come in at nearly one per cycle, the
    // copy path taking what it can and the fetch path the rest
    task automatic t_hot_rate();
        int n = 600;
        int copied;
        longint start;
        longint taken;
        longint beats_before;
        real copy_rate;
        fq_ready_pct = 100;
        lc_ready_pct = 100;
        for (int r = 0; r < 8; r++) void'(issue(10, 1'b0, 100 + r));
        drain();
        copied = hits_q;
        merge_on = 1'b0;
        for (int i = 0; i < n; i++) void'(issue(10, 1'b0, 100 + (i % 8)));
        start = cycle;
        beats_before = copy_beats;
        while (stim.size() > 0) @(posedge clk);
        taken = cycle - start;
        copy_rate = real'(copy_beats - beats_before) / real'(taken);
        checks++;
        if (taken > 2 * n) error("lookups of cached rows are held to the copy rate");
        drain();
        copied = hits_q - copied;
        $display("rate %0d lookups of cached eight-beat rows in %0d cycles, %0d copied, %0.2f copy beats per cycle",
                 n, taken, copied, copy_rate);
        checks++;
        if (copied < n / 16) error("lookups of cached rows were not copied while the copy path had room");
        checks++;
        if (copy_rate < 1.8) error("copy engine below two beats per cycle with no fill writes");
        merge_on = 1'b1;
        fq_ready_pct = 90;
        lc_ready_pct = 90;
    endtask

    // Each row looked up again once its first entry has landed every beat,
    // before its fill is validated, so the second lookup finds the fill
    // still pending and must not fill a second way
    task automatic t_refill();
        int again = 0;
        for (int i = 0; i < 60; i++) begin
            longint row = longint'($urandom_range(0, 50000));
            int j = issue(2, 1'b0, row);
            while (res_entry.exists(j) == 0 || ents[res_entry[j]].id != j || ents[res_entry[j]].state != E_LANDING) begin
                @(posedge clk);
            end
            j = issue(2, 1'b0, row);
            wait_id(j);
            if (res_src[j] == 1) again++;
            wait_cycles($urandom_range(0, 20));
        end
        drain();
        $display("refill %0d of 60 second lookups found the fill pending", again);
        checks++;
        if (again == 0) error("no second lookup came while the first fill was pending");
    endtask

    // Requests that do not qualify pass at one per cycle
    task automatic t_pass();
        longint start;
        fq_ready_pct = 100;
        for (int i = 0; i < 2000; i++) void'(issue(11, 1'b0, i, 1'b0));
        start = cycle;
        while (stim.size() > 0) @(posedge clk);
        $display("rate %0d requests passed in %0d cycles", 2000, cycle - start);
        checks++;
        if (cycle - start > 2000 + 20) error("requests that do not qualify pass at less than one per cycle");
        drain();
        fq_ready_pct = 90;
    endtask

    // Orphans among requests that wait ahead of a stalled lg_fetch, in the
    // miss FIFO (with a fill under way) and in the bypass FIFO, are dropped
    // within a few cycles while the live requests ahead of them stay. The
    // dropped fills leave their lines invalid.
    task automatic t_orphan_queue();
        int ids[$];
        int again[$];
        bit fills[$];
        logic [`LG_NUM_ENTRIES-1:0] marks = '0;
        longint mark;
        fq_ready_pct = 0;
        wait_cycles(4);
        for (int i = 0; i < 10; i++) begin
            bit fill = (i % 5) != 4;
            fills.push_back(fill);
            ids.push_back(fill ? issue(1, 1'b0, 100 + i) : issue(2, 1'b0, i, 1'b0));
        end
        for (int n = 0; n < 200 && (stim.size() != 0 || cur_e >= 0); n++) @(posedge clk);
        wait_cycles(4);
        foreach (ids[i]) begin
            checks++;
            if (ents[res_entry[ids[i]]].state != E_WAIT || res_src[ids[i]] != 0) begin
                error($sformatf("request %0d is not waiting ahead of lg_fetch", ids[i]));
            end
        end
        // One write of the whole vector, so that no marking is lost to
        // another process's write of the same cycle
        foreach (ids[i]) begin
            if (i % 2 == 1) marks[res_entry[ids[i]]] = 1'b1;
        end
        entry_orphan <= entry_orphan | marks;
        mark = cycle;
        wait_cycles(24);
        foreach (ids[i]) begin
            checks++;
            if (i % 2 == 1 && res_src[ids[i]] != 4) begin
                error($sformatf("orphan request %0d still waits %0d cycles after the marking", ids[i], cycle - mark));
            end else if (i % 2 == 0 && res_src[ids[i]] != 0) begin
                error($sformatf("live request %0d left without lg_fetch taking it", ids[i]));
            end
        end
        fq_ready_pct = 90;
        drain();
        foreach (ids[i]) begin
            if (fills[i]) again.push_back(issue(1, 1'b0, 100 + i));
            else again.push_back(-1);
            if (again[i] >= 0) wait_id(again[i]);
        end
        foreach (ids[i]) begin
            if (again[i] >= 0) begin
                expect_src(again[i], (i % 2 == 1) ? 1 : 2, (i % 2 == 1) ? "row of a dropped fill" : "row of a live fill");
            end
        end
    endtask

    task automatic finish_test();
        if (fill_beats > 0) $display("fill queue full %0d of %0d fill beats", fill_full, fill_beats);
        $display("checks %0d", checks);
        $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
        $finish;
    endtask

    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "skew";
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) ents[e].state = E_FREE;
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (3) @(posedge clk);
        case (test_name)
            "skew":      t_skew();
            "same_set":  t_same_set();
            "span":      t_span();
            "r24":       t_r24();
            "inv_range": t_inv_range();
            "define":    t_define();
            "inv_race":  t_inv_race();
            "uinv":      t_uinv();
            "fill_uinv": t_fill_uinv();
            "slverr":    t_slverr();
            "orphan":    t_orphan();
            "orphan_queue": t_orphan_queue();
            "pass":      t_pass();
            "backlog":   t_backlog();
            "refill":    t_refill();
            "hot_rate":  t_hot_rate();
            default:     error($sformatf("unknown test %s", test_name));
        endcase
        check_idle();
        finish_test();
    end

endmodule
