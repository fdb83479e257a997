`include "lg_defines.vh"

// lg_fetch unit testbench. A two-port AXI memory model reorders bursts
// across IDs, interleaves their beats, stalls AR and R and returns SLVERR or
// DECERR on chosen beats. Every landing beat and stream beat is checked
// against the memory contents and the address rules of the specification.
module tb_fetch;

    string  test_name;
    int     seed;
    int     num_rows;
    int     num_streams;
    int     lat_min;
    int     lat_max;
    int     stream_lat_min;
    int     stream_lat_max;
    int     arready_pct;
    int     rvalid_pct;
    int     hold_pct;
    int     fq_pct;
    int     stream_pct;
    int     max_cycles;
    int     reset_at;

    // Progress bounds of the progress test. Both are the specification's
    // figure for a whole abort.
    localparam int RETURN_BOUND = 1000;
    localparam int ABORT_BOUND = 1000;

    // Outstanding beats per port allowed by the specification
    localparam int ROW_BEAT_LIMIT = 256;
    localparam int STREAM_BEAT_LIMIT = 128;

    bit clk = 1'b0;
    bit rst_n = 1'b0;
    longint cycle = 0;
    int errors = 0;
    longint checks = 0;

    always #5 clk = ~clk;

    // DUT ports
    logic                             arvalid  [0:1];
    logic                             arready  [0:1];
    logic [          `LG_RD_ID_W-1:0] arid     [0:1];
    logic [           `LG_ADDR_W-1:0] araddr   [0:1];
    logic [                      7:0] arlen    [0:1];
    logic [                      2:0] arsize   [0:1];
    logic [                      1:0] arburst  [0:1];
    logic [                      3:0] arcache  [0:1];
    logic [                      2:0] arprot   [0:1];
    logic                             rvalid   [0:1];
    logic                             rready   [0:1];
    logic [          `LG_RD_ID_W-1:0] rid      [0:1];
    logic [           `LG_DATA_W-1:0] rdata    [0:1];
    logic [                      1:0] rresp    [0:1];
    logic                             rlast    [0:1];
    logic                             abort_valid;
    logic [          `LG_QUEUE_W-1:0] abort_queue;
    logic [       `LG_NUM_QUEUES-1:0] abort_active;
    wire  [       `LG_NUM_QUEUES-1:0] fetch_q_busy;
    logic                             geo_wr_valid;
    logic [          `LG_TABLE_W-1:0] geo_wr_table;
    logic                             geo_wr_slot;
    logic [           `LG_ADDR_W-1:0] geo_wr_base;
    logic [                     31:0] geo_wr_stride;
    wire                              fetch_init_done;
    logic                             sreq_valid [0:2];
    wire                              sreq_ready [0:2];
    logic [           `LG_ADDR_W-1:0] sreq_addr  [0:2];
    logic [          `LG_BEATS_W-1:0] sreq_beats [0:2];
    logic [         `LG_SR_TAG_W-1:0] sreq_tag   [0:2];
    logic [          `LG_QUEUE_W-1:0] sreq_queue [0:2];
    wire                              sr_valid;
    wire  [      `LG_SR_CLIENT_W-1:0] sr_client;
    wire  [         `LG_SR_TAG_W-1:0] sr_tag;
    wire  [           `LG_DATA_W-1:0] sr_data;
    wire  [                      1:0] sr_resp;
    wire                              sr_last;
    logic                             fq_valid;
    wire                              fq_ready;
    logic [          `LG_ENTRY_W-1:0] fq_entry;
    logic [          `LG_TABLE_W-1:0] fq_table;
    logic                             fq_gen_slot;
    logic [            `LG_ROW_W-1:0] fq_row;
    logic [          `LG_CHUNK_W-1:0] fq_chunk;
    logic [          `LG_BEATS_W-1:0] fq_beats;
    logic [      `LG_NUM_ENTRIES-1:0] entry_orphan;
    logic [      `LG_NUM_ENTRIES-1:0] entry_nofill;
    wire                              l_valid  [0:1];
    wire  [          `LG_ENTRY_W-1:0] l_entry  [0:1];
    wire  [      `LG_LAND_ADDR_W-1:0] l_addr   [0:1];
    wire  [           `LG_DATA_W-1:0] l_data   [0:1];
    wire  [                      1:0] l_resp   [0:1];
    wire  [          `LG_BEATS_W-1:0] l_beats  [0:1];
    logic                             l_hold   [0:1];
    /* verilator lint_off UNUSEDSIGNAL */
    // Nothing is dropped ahead of A0 in this testbench
    wire                              fq_drop_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                              drop_valid;
    wire  [          `LG_ENTRY_W-1:0] drop_entry;
    wire  [          `LG_BEATS_W-1:0] drop_beats;
    wire  [          `LG_BEATS_W-1:0] drop_total;

    lg_fetch u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .m_axi_rd0_arvalid(arvalid[0]),
        .m_axi_rd0_arready(arready[0]),
        .m_axi_rd0_arid   (arid[0]),
        .m_axi_rd0_araddr (araddr[0]),
        .m_axi_rd0_arlen  (arlen[0]),
        .m_axi_rd0_arsize (arsize[0]),
        .m_axi_rd0_arburst(arburst[0]),
        .m_axi_rd0_arcache(arcache[0]),
        .m_axi_rd0_arprot (arprot[0]),
        .m_axi_rd0_rvalid (rvalid[0]),
        .m_axi_rd0_rready (rready[0]),
        .m_axi_rd0_rid    (rid[0]),
        .m_axi_rd0_rdata  (rdata[0]),
        .m_axi_rd0_rresp  (rresp[0]),
        .m_axi_rd0_rlast  (rlast[0]),
        .m_axi_rd1_arvalid(arvalid[1]),
        .m_axi_rd1_arready(arready[1]),
        .m_axi_rd1_arid   (arid[1]),
        .m_axi_rd1_araddr (araddr[1]),
        .m_axi_rd1_arlen  (arlen[1]),
        .m_axi_rd1_arsize (arsize[1]),
        .m_axi_rd1_arburst(arburst[1]),
        .m_axi_rd1_arcache(arcache[1]),
        .m_axi_rd1_arprot (arprot[1]),
        .m_axi_rd1_rvalid (rvalid[1]),
        .m_axi_rd1_rready (rready[1]),
        .m_axi_rd1_rid    (rid[1]),
        .m_axi_rd1_rdata  (rdata[1]),
        .m_axi_rd1_rresp  (rresp[1]),
        .m_axi_rd1_rlast  (rlast[1]),
        .abort_valid      (abort_valid),
        .abort_mask     (`LG_NUM_QUEUES'(1) << abort_queue),
        .abort_active     (abort_active),
        .fetch_q_busy     (fetch_q_busy),
        .geo_wr_valid     (geo_wr_valid),
        .geo_wr_table     (geo_wr_table),
        .geo_wr_slot      (geo_wr_slot),
        .geo_wr_base      (geo_wr_base),
        .geo_wr_stride    (geo_wr_stride),
        .fetch_init_done  (fetch_init_done),
        .sq_req_valid     (sreq_valid[0]),
        .sq_req_ready     (sreq_ready[0]),
        .sq_req_addr      (sreq_addr[0]),
        .sq_req_beats     (sreq_beats[0]),
        .sq_req_tag       (sreq_tag[0]),
        .sq_req_queue     (sreq_queue[0]),
        .si_req_valid     (sreq_valid[1]),
        .si_req_ready     (sreq_ready[1]),
        .si_req_addr      (sreq_addr[1]),
        .si_req_beats     (sreq_beats[1]),
        .si_req_tag       (sreq_tag[1]),
        .si_req_queue     (sreq_queue[1]),
        .su_req_valid     (sreq_valid[2]),
        .su_req_ready     (sreq_ready[2]),
        .su_req_addr      (sreq_addr[2]),
        .su_req_beats     (sreq_beats[2]),
        .su_req_tag       (sreq_tag[2]),
        .su_req_queue     (sreq_queue[2]),
        .sr_valid         (sr_valid),
        .sr_client        (sr_client),
        .sr_tag           (sr_tag),
        .sr_data          (sr_data),
        .sr_resp          (sr_resp),
        .sr_last          (sr_last),
        .fq_valid         (fq_valid),
        .fq_ready         (fq_ready),
        .fq_entry         (fq_entry),
        .fq_table         (fq_table),
        .fq_gen_slot      (fq_gen_slot),
        .fq_row           (fq_row),
        .fq_chunk         (fq_chunk),
        .fq_beats         (fq_beats),
        .fq_drop_valid    (1'b0),
        .fq_drop_ready    (fq_drop_ready),
        .fq_drop_entry    ('0),
        .fq_drop_beats    ('0),
        .entry_orphan     (entry_orphan),
        .entry_nofill     (entry_nofill),
        .l0_valid         (l_valid[0]),
        .l0_entry         (l_entry[0]),
        .l0_addr          (l_addr[0]),
        .l0_data          (l_data[0]),
        .l0_resp          (l_resp[0]),
        .l0_beats         (l_beats[0]),
        .l1_valid         (l_valid[1]),
        .l1_entry         (l_entry[1]),
        .l1_addr          (l_addr[1]),
        .l1_data          (l_data[1]),
        .l1_resp          (l_resp[1]),
        .l1_beats         (l_beats[1]),
        .l0_hold          (l_hold[0]),
        .l1_hold          (l_hold[1]),
        .drop_valid       (drop_valid),
        .drop_entry       (drop_entry),
        .drop_beats       (drop_beats),
        .drop_total       (drop_total)
    );

    // Memory contents and error beats
    function automatic longint unsigned mix64(longint unsigned x);
        x = x + 64'h9E3779B97F4A7C15;
        x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
        x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
        return x ^ (x >> 31);
    endfunction

    function automatic logic [511:0] mem_beat(longint unsigned beat_addr);
        logic [511:0] beat;
        for (int k = 0; k < 8; k++) beat[64*k+:64] = mix64(beat_addr + 8 * k);
        return beat;
    endfunction

    int err_period = 0;

    function automatic logic [1:0] mem_resp(longint unsigned beat_addr);
        longint unsigned h;
        if (err_period == 0) return `LG_AXI_RESP_OKAY;
        h = mix64(beat_addr ^ 64'h5555) % err_period;
        if (h == 0) return `LG_AXI_RESP_SLVERR;
        if (h == 1) return `LG_AXI_RESP_DECERR;
        return `LG_AXI_RESP_OKAY;
    endfunction

    function automatic bit port_of(longint unsigned addr);
        return ^addr[63:12];
    endfunction

    // Tables and rows, from the specification. Each test table sits at its own
    // (table, generation slot), whose geometry is written before its rows.
    typedef struct {
        int              table_id;
        int              slot;
        int              fmt;
        int              dim;
        longint unsigned base;
        longint unsigned stride;
        longint unsigned rows;
    } job_t;

    job_t jobs[`LG_NUM_JOBS];
    int   num_jobs;

    function automatic int row_bytes(int fmt, int dim);
        case (fmt)
            `LG_FMT_FP32: return 4 * dim;
            `LG_FMT_BF16, `LG_FMT_FP16: return 2 * dim;
            `LG_FMT_FP8: return dim;
            `LG_FMT_INT8: return 8 + dim;
            default: return 8 + dim / 2;
        endcase
    endfunction

    function automatic void set_job(int j, int fmt, int dim, longint unsigned base, longint unsigned stride,
                                    longint unsigned rows);
        // Neighbours share a table or a slot, so a wrong address bit shows
        jobs[j] = '{table_id: (37 * (j / 2) + 5) % `LG_NUM_TABLES, slot: (j % 2), fmt: fmt, dim: dim, base: base,
                    stride: stride, rows: rows};
    endfunction

    // Geometry write, as lg_reconf does at a define
    task automatic write_geometry(int j);
        geo_wr_valid  = 1'b1;
        geo_wr_table  = jobs[j].table_id[`LG_TABLE_W-1:0];
        geo_wr_slot   = jobs[j].slot[0];
        geo_wr_base   = jobs[j].base;
        geo_wr_stride = jobs[j].stride[31:0];
    endtask

    // Expected landing beats, keyed by entry and landing address
    typedef struct {
        longint unsigned addr;
        int              beats;
        int              port;
    } land_t;

    land_t  expect_land[longint];
    int     entry_left[`LG_NUM_ENTRIES];
    int     free_entries[$];
    longint beats_expected = 0;
    longint beats_landed = 0;
    int     rows_sent = 0;
    int     rows_done = 0;
    int     entry_total[`LG_NUM_ENTRIES];
    int     entry_job[`LG_NUM_ENTRIES];
    int     entry_dropped[`LG_NUM_ENTRIES];
    longint orphan_at[`LG_NUM_ENTRIES];
    int     orphan_pct = 0;
    int     orphans_marked = 0;
    int     rows_dropped = 0;
    int     rows_part_dropped = 0;
    longint beats_dropped = 0;
    longint row_ar_beats = 0;
    longint crossing_rows = 0;

    function automatic longint land_key(int e, int a);
        return (longint'(e) << 16) | longint'(a);
    endfunction

    // Stream clients
    typedef struct {
        longint unsigned addr;
        int              beats;
        int              got;
        longint          asked;
    } sreq_t;

    sreq_t  stream_out[3][int];
    int     streams_sent = 0;
    int     streams_done = 0;

    // Memory model, one per port
    typedef struct {
        int              id;
        longint unsigned addr;
        int              len;
        int              sent;
        longint          ready_at;
        bit              row;
    } burst_t;

    burst_t bursts[2][$];
    bit     r_hold [0:1];
    int     r_pick [0:1];
    int     row_beats_out [0:1];
    int     max_row_beats [0:1];
    int     stream_beats_out [0:1];
    int     max_stream_beats [0:1];
    int     bursts_out [0:1];
    int     max_bursts [0:1];
    longint ar_count [0:1];

    localparam longint unsigned STREAM_REGION = 64'hF000_0000_0000_0000;

    // Oldest burst of each ID is eligible once its latency has passed
    function automatic int pick_burst(int p);
        int cand[$];
        bit seen[int];
        foreach (bursts[p][k]) begin
            if (seen.exists(bursts[p][k].id)) continue;
            seen[bursts[p][k].id] = 1;
            if (bursts[p][k].ready_at <= cycle) cand.push_back(k);
        end
        if (cand.size() == 0) return -1;
        return cand[$urandom_range(cand.size() - 1)];
    endfunction

    // Sampling at the clock edge
    bit s_ar [0:1];
    bit s_r  [0:1];
    bit s_fq;
    bit s_sq [0:2];
    int hold_run [0:1];

    function automatic void fail(string msg);
        errors++;
        if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    // Cycles in reset, and cycles since the last reset ended
    int reset_cycles = 0;
    int live_cycles = 0;

    always @(posedge clk) begin
        reset_cycles = rst_n ? 0 : reset_cycles + 1;
        live_cycles  = rst_n ? live_cycles + 1 : 0;
        if (rst_n) begin
            for (int p = 0; p < 2; p++) begin
                s_ar[p] = arvalid[p] && arready[p];
                s_r[p]  = rvalid[p] && rready[p];
                if (s_ar[p]) check_ar(p);
                if (l_valid[p]) check_land(p);
                // Hold must stop the beats within three cycles
                if (l_valid[p] && hold_run[p] > 3) fail($sformatf("port %0d landed a beat %0d cycles into hold", p, hold_run[p]));
                hold_run[p] = l_hold[p] ? hold_run[p] + 1 : 0;
            end
            s_fq = fq_valid && fq_ready;
            if (s_fq && geo_wr_valid) begin
                geo_races++;
                if (geo_wr_table == fq_table) geo_races_table++;
                if (geo_wr_slot == fq_gen_slot) geo_races_slot++;
            end
            for (int c = 0; c < 3; c++) s_sq[c] = sreq_valid[c] && sreq_ready[c];
            if (sr_valid) check_stream();
            if (drop_valid) check_drop();
            if (!fetch_init_done && live_cycles > 2) fail("fetch_init_done low after reset");
        end else begin
            for (int p = 0; p < 2; p++) begin
                s_ar[p] = 0;
                s_r[p]  = 0;
                // Registered outputs fall at the first reset edge
                if (reset_cycles > 1 && (arvalid[p] === 1'b1 || rready[p] === 1'b1))
                    fail("AXI valid or ready high in reset");
            end
            s_fq = 0;
            for (int c = 0; c < 3; c++) s_sq[c] = 0;
        end
    end

    function automatic void check_ar(int p);
        longint unsigned a = araddr[p];
        int n = arlen[p] + 1;
        burst_t b;
        checks++;
        if (a[5:0] != 0) fail($sformatf("port %0d AR address %h not beat aligned", p, a));
        if ((a & 64'hFFF) + 64 * n > 4096) fail($sformatf("port %0d AR %h len %0d crosses 4 KB", p, a, n));
        if (n > 64) fail("burst longer than 64 beats");
        if (arsize[p] != `LG_AXI_SIZE_64B || arburst[p] != `LG_AXI_BURST_INCR || arcache[p] != 4'b0011 || arprot[p] != 3'b000)
            fail("AR attributes wrong");
        if (port_of(a) != p) fail($sformatf("address %h on port %0d, hash says %0d", a, p, port_of(a)));
        b.id       = arid[p];
        b.addr     = a;
        b.len      = n;
        b.sent     = 0;
        b.row      = (a[63:40] != STREAM_REGION[63:40]);
        b.ready_at = cycle + (b.row ? $urandom_range(lat_max, lat_min) : $urandom_range(stream_lat_max, stream_lat_min));
        if (reserve_test) reserve_ar(p, b);
        if (abort_test) abort_ar(p, b);
        bursts[p].push_back(b);
        ar_count[p]++;
        bursts_out[p]++;
        if (bursts_out[p] > max_bursts[p]) max_bursts[p] = bursts_out[p];
        if (bursts_out[p] > 256) fail($sformatf("port %0d has %0d bursts outstanding", p, bursts_out[p]));
        if (b.row) begin
            row_ar_beats += n;
            row_beats_out[p] += n;
            if (row_beats_out[p] > max_row_beats[p]) max_row_beats[p] = row_beats_out[p];
            if (row_beats_out[p] > ROW_BEAT_LIMIT) fail($sformatf("port %0d has %0d row beats outstanding", p, row_beats_out[p]));
        end else begin
            stream_beats_out[p] += n;
            if (stream_beats_out[p] > max_stream_beats[p]) max_stream_beats[p] = stream_beats_out[p];
            if (stream_beats_out[p] > STREAM_BEAT_LIMIT)
                fail($sformatf("port %0d has %0d stream beats outstanding", p, stream_beats_out[p]));
        end
    endfunction

    function automatic void check_land(int p);
        longint k = land_key(l_entry[p], l_addr[p]);
        checks++;
        if (!expect_land.exists(k)) begin
            fail($sformatf("unexpected landing beat entry %0d address %0d on port %0d", l_entry[p], l_addr[p], p));
            return;
        end
        if (l_data[p] !== mem_beat(expect_land[k].addr)) fail($sformatf("entry %0d address %0d: wrong data", l_entry[p], l_addr[p]));
        if (l_resp[p] !== mem_resp(expect_land[k].addr)) fail($sformatf("entry %0d address %0d: wrong response", l_entry[p], l_addr[p]));
        if (l_beats[p] !== expect_land[k].beats) fail($sformatf("entry %0d: total %0d, expected %0d", l_entry[p], l_beats[p], expect_land[k].beats));
        if (expect_land[k].port != p) fail($sformatf("entry %0d address %0d landed on port %0d", l_entry[p], l_addr[p], p));
        expect_land.delete(k);
        beats_landed++;
        entry_left[l_entry[p]]--;
        if (entry_left[l_entry[p]] == 0) entry_done(l_entry[p]);
    endfunction

    // Beats of an orphan entry's unissued bursts, reported without data
    function automatic void check_drop();
        int e = drop_entry;
        checks++;
        if (!entry_orphan[e]) begin
            fail($sformatf("drop of entry %0d, which is not an orphan", e));
            return;
        end
        if (entry_left[e] <= 0) begin
            fail($sformatf("drop of entry %0d, which has no beats left", e));
            return;
        end
        if (drop_total != entry_total[e]) fail($sformatf("drop of entry %0d: total %0d, expected %0d", e, drop_total, entry_total[e]));
        if (drop_beats == 0 || drop_beats > entry_left[e])
            fail($sformatf("drop of entry %0d: %0d beats with %0d left", e, drop_beats, entry_left[e]));
        entry_dropped[e] += drop_beats;
        entry_left[e] -= drop_beats;
        beats_dropped += drop_beats;
        if (entry_left[e] <= 0) entry_done(e);
    endfunction

    // Every beat of the entry has landed or been dropped. The beats still
    // expected are exactly the dropped ones, and none of them may come later.
    function automatic void entry_done(int e);
        int left = 0;
        for (int a = 0; a < `LG_LAND_BEATS; a++) begin
            longint k = land_key(e, a);
            if (expect_land.exists(k)) begin
                left++;
                expect_land.delete(k);
            end
        end
        checks++;
        if (left != entry_dropped[e])
            fail($sformatf("entry %0d complete with %0d beats unlanded and %0d dropped", e, left, entry_dropped[e]));
        if (entry_dropped[e] > 0) rows_dropped++;
        if (entry_dropped[e] > 0 && entry_dropped[e] < entry_total[e]) rows_part_dropped++;
        entry_orphan[e]  = 1'b0;
        orphan_at[e]     = -1;
        entry_dropped[e] = 0;
        free_entries.push_back(e);
        rows_done++;
    endfunction

    function automatic void check_stream();
        int c = sr_client;
        int t = sr_tag;
        checks++;
        if (c > 2 || !stream_out[c].exists(t)) begin
            fail($sformatf("stream beat for client %0d tag %0d not outstanding", c, t));
            return;
        end
        begin
            longint unsigned a = stream_out[c][t].addr + 64 * stream_out[c][t].got;
            if (sr_data !== mem_beat(a)) fail($sformatf("stream client %0d tag %0d beat %0d: wrong data", c, t, stream_out[c][t].got));
            if (sr_resp !== mem_resp(a)) fail("stream beat with wrong response");
            stream_out[c][t].got++;
            if (sr_last !== (stream_out[c][t].got == stream_out[c][t].beats)) fail("stream last flag wrong");
            if (stream_out[c][t].got == stream_out[c][t].beats) begin
                if (reserve_test && cycle - stream_out[c][t].asked > reserve_data_worst)
                    reserve_data_worst = cycle - stream_out[c][t].asked;
                stream_out[c].delete(t);
                streams_done++;
            end
        end
    endfunction

    // Geometry test. Before each row request the geometry of its table slot
    // is rewritten, and while the request waits for fq_ready another slot
    // gets a new base and stride in every cycle.
    bit     geo_test = 0;
    int     geo_next = -1;
    bit     geo_fresh = 0;
    int     geo_pending = -1;
    longint geo_races = 0;
    longint geo_races_table = 0;
    longint geo_races_slot = 0;
    longint geo_rewrites = 0;
    longint geo_rewrites_busy = 0;

    function automatic void new_geometry(int j);
        jobs[j].base   = 64'h1_0000_0000 * (j + 1) + 4 * $urandom_range(100000);
        jobs[j].stride = row_bytes(jobs[j].fmt, jobs[j].dim) + 4 * $urandom_range(5000);
    endfunction

    task automatic drive_geometry();
        int other;
        geo_wr_valid = 1'b0;
        if (!fq_valid) geo_pending = -1;
        geo_fresh = 0;
        if (!fq_valid && geo_next < 0 && rows_sent < num_rows && free_entries.size() > 0) begin
            int busy = 0;
            geo_next = $urandom_range(num_jobs - 1);
            for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
                if (entry_left[e] > 0 && entry_job[e] != geo_next) busy++;
            end
            geo_rewrites++;
            if (busy > 0) geo_rewrites_busy++;
            new_geometry(geo_next);
            write_geometry(geo_next);
            geo_fresh = 1;
            return;
        end
        // Any slot but the one of the waiting or next request
        do other = $urandom_range(num_jobs - 1);
        while (other == geo_next || other == geo_pending);
        new_geometry(other);
        write_geometry(other);
    endtask

    // Stream reservation test
    //
    // A round fills one read port with slow row bursts up to its row budget
    // (256 beats, or the 208 nodes left when 32 of 256 are kept for stream
    // reads and 16 for reads of queues in abort) and then asks for 32 stream
    // reads of one or two beats on that port. With ARREADY high, each stream
    // AR must be taken within STREAM_AR_BOUND cycles of its request, however
    // long the rows take. The bound leaves room for one AR ahead and for the
    // three clients taking turns.
    localparam int STREAM_NODES = 32;
    localparam int ABORT_NODES = 16;
    localparam int ROW_NODES = 256 - STREAM_NODES - ABORT_NODES;
    localparam int ROW_BEATS = ROW_BEAT_LIMIT;
    localparam int STREAM_AR_BOUND = 16;
    localparam int ROW_LATENCY = 5000;
    localparam int RESERVE_ROUNDS = 2;

    bit     reserve_test = 0;
    int     reserve_round = 0;
    int     reserve_phase = 0;
    longint reserve_since = 0;
    longint reserve_last_row_ar = 0;
    int     reserve_asked = 0;
    int     reserve_issued = 0;
    int     reserve_issued_all = 0;
    longint reserve_ask_at[longint unsigned];
    int     reserve_ar_worst = 0;
    int     reserve_shared = 0;
    int     reserve_peak = 0;
    int     reserve_held_bursts = 0;
    int     reserve_held_beats = 0;
    int     reserve_row_size = 0;
    longint reserve_data_worst = 0;

    function automatic int row_bursts_out(int p);
        int n = 0;
        foreach (bursts[p][k]) if (bursts[p][k].row) n++;
        return n;
    endfunction

    // Called at each AR before the burst joins the memory model
    function automatic void reserve_ar(int p, burst_t b);
        int rows_on_id = 0;
        int streams = 1;
        int wait_cycles;
        if (b.row) begin
            reserve_last_row_ar = cycle;
            return;
        end
        if (!reserve_ask_at.exists(b.addr)) begin
            fail($sformatf("stream AR at %h on port %0d was not asked for", b.addr, p));
            return;
        end
        foreach (bursts[p][k]) begin
            if (bursts[p][k].row && bursts[p][k].id == b.id) rows_on_id++;
            if (!bursts[p][k].row) streams++;
        end
        wait_cycles = int'(cycle - reserve_ask_at[b.addr]);
        reserve_ask_at.delete(b.addr);
        reserve_issued++;
        reserve_issued_all++;
        if (wait_cycles > reserve_ar_worst) reserve_ar_worst = wait_cycles;
        if (wait_cycles > STREAM_AR_BOUND)
            fail($sformatf("stream AR on port %0d taken %0d cycles after its request (bound %0d) with %0d row bursts of %0d beats outstanding",
                           p, wait_cycles, STREAM_AR_BOUND, row_bursts_out(p), row_beats_out[p]));
        if (rows_on_id > 0) reserve_shared++;
        if (streams > reserve_peak) reserve_peak = streams;
        if (reserve_issued == 1 || row_bursts_out(p) < reserve_held_bursts) reserve_held_bursts = row_bursts_out(p);
        if (reserve_issued == 1 || row_beats_out[p] < reserve_held_beats) reserve_held_beats = row_beats_out[p];
    endfunction

    task automatic drive_reserve();
        int p = reserve_round;
        case (reserve_phase)
            0: begin
                // Fill port p with rows of job p
                if (!fq_valid && free_entries.size() > 0) request_row(reserve_round, p);
                if (fq_valid && cycle - reserve_last_row_ar >= 20
                    && (row_beats_out[p] + fq_beats > ROW_BEATS || row_bursts_out(p) >= ROW_NODES)) begin
                    reserve_phase    = 1;
                    reserve_since    = cycle;
                    reserve_row_size = fq_beats;
                end else if (cycle - reserve_since > 3000) begin
                    fail($sformatf("round %0d: port %0d never reached its row budget (%0d bursts, %0d beats)",
                                   reserve_round, p, row_bursts_out(p), row_beats_out[p]));
                    reserve_phase = 2;
                end
            end
            1: begin
                // Stream reads on the full port, one per free client a cycle
                for (int c = 0; c < 3; c++) begin
                    if (!sreq_valid[c] && reserve_asked < STREAM_NODES) begin
                        request_stream(c, p, $urandom_range(2, 1), 0);
                        reserve_ask_at[sreq_addr[c]] = cycle;
                        reserve_asked++;
                    end
                end
                if (reserve_issued == STREAM_NODES) begin
                    reserve_phase = 2;
                end else if (cycle - reserve_since > 2000) begin
                    fail($sformatf("round %0d: %0d of %0d stream ARs went out", reserve_round, reserve_issued, STREAM_NODES));
                    reserve_phase = 2;
                end
            end
            default: begin
                // Drain, report and start the next round
                if (!fq_valid && expect_land.size() == 0 && streams_done == streams_sent) begin
                    $display("stream_reserve round %0d, port %0d: %0d row bursts (%0d beats) held, %0d stream ARs at worst %0d cycles after request (bound %0d), %0d on an ID with a row burst ahead, %0d stream reads out at once, last beat at worst %0d cycles after request",
                             reserve_round, p, reserve_held_bursts, reserve_held_beats, reserve_issued, reserve_ar_worst,
                             STREAM_AR_BOUND, reserve_shared, reserve_peak, reserve_data_worst);
                    if (reserve_peak < STREAM_NODES)
                        fail($sformatf("round %0d: only %0d stream reads were out at once", reserve_round, reserve_peak));
                    if (reserve_held_bursts < ROW_NODES && reserve_held_beats + reserve_row_size <= ROW_BEATS)
                        fail($sformatf("round %0d: the port was not full at every stream AR", reserve_round));
                    reserve_round++;
                    reserve_phase = 0;
                    reserve_since = cycle;
                    reserve_asked = 0;
                    reserve_issued = 0;
                    reserve_ar_worst = 0;
                    reserve_shared = 0;
                    reserve_peak = 0;
                    reserve_data_worst = 0;
                    if (reserve_round == RESERVE_ROUNDS) begin
                        reserve_test = 0;
                        num_rows     = rows_sent;
                        num_streams  = streams_sent;
                    end
                end
            end
        endcase
    endtask

    // Abort priority test
    //
    // Rounds 0 and 1 fill one read port with slow rows up to the row budget
    // and then with stream reads of queue 1 until one of them waits, which
    // must be at the part of the stream budget that reads of running queues
    // may use (80 of 128 beats in round 0 with eight-beat reads, 32 nodes in
    // round 1 with one-beat reads). Reads of queue 5, which is in abort, must
    // then each be taken within ABORT_AR_BOUND cycles while the read of queue
    // 1 keeps waiting, up to the 48 beats or 16 nodes kept for them, and the
    // next one must wait. In round 2 the budgets are empty, and a read of
    // queue 1 and one of queue 5 asked in the same cycle must leave in the
    // order 5, 1. Queue 5 is marked by abort_active, or by the broadcast
    // alone in the cycle of the request, in turns.
    localparam int ABORT_AR_BOUND = 8;
    localparam int ABORT_ROUNDS = 3;
    localparam int ABORT_QUEUE = 5;
    localparam int OPEN_QUEUE = 1;
    localparam int ABORT_WAIT = 300;
    localparam int PRIORITY_PAIRS = 12;

    bit     abort_test = 0;
    int     abort_round = 0;
    int     abort_phase = 0;
    int     abort_rounds_done = 0;
    longint abort_since = 0;
    longint abort_last_ar = 0;
    longint abort_ask_at[longint unsigned];
    longint open_ask_at[longint unsigned];
    int     abort_taken = 0;
    int     abort_worst = 0;
    int     open_taken = 0;
    int     open_beats = 0;
    int     open_nodes = 0;
    int     pair_count = 0;
    bit     pair_abort_seen = 0;
    longint unsigned pair_open_addr = 0;
    longint unsigned pair_abort_addr = 0;

    // Called at each AR before the burst joins the memory model
    function automatic void abort_ar(int p, burst_t b);
        if (b.row) begin
            abort_last_ar = cycle;
            return;
        end
        abort_last_ar = cycle;
        if (abort_ask_at.exists(b.addr)) begin
            int wait_cycles = int'(cycle - abort_ask_at[b.addr]);
            abort_ask_at.delete(b.addr);
            abort_taken++;
            if (wait_cycles > abort_worst) abort_worst = wait_cycles;
            if (abort_phase == 2 && wait_cycles > ABORT_AR_BOUND)
                fail($sformatf("round %0d: read of the aborting queue taken %0d cycles after its request (bound %0d)",
                               abort_round, wait_cycles, ABORT_AR_BOUND));
            if (abort_phase == 3)
                fail($sformatf("round %0d: read of the aborting queue taken past the kept budget, %0d stream beats out",
                               abort_round, stream_beats_out[p]));
            if (abort_round == 2 && b.addr == pair_abort_addr) pair_abort_seen = 1;
        end else if (open_ask_at.exists(b.addr)) begin
            open_ask_at.delete(b.addr);
            open_taken++;
            if (abort_phase == 1) begin
                open_beats += b.len;
                open_nodes++;
            end
            if (abort_phase == 2 || abort_phase == 3)
                fail($sformatf("round %0d: read of a running queue taken from the kept budget", abort_round));
            if (abort_round == 2 && b.addr == pair_open_addr && !pair_abort_seen)
                fail("round 2: read of a running queue left ahead of one of the aborting queue asked with it");
        end else begin
            fail($sformatf("stream AR at %h on port %0d was not asked for", b.addr, p));
        end
    endfunction

    function automatic void mark_abort();
        // Odd requests are marked by the broadcast alone in their first cycle
        if (abort_taken % 2 == 1) begin
            abort_valid = 1'b1;
            abort_queue = ABORT_QUEUE;
            abort_active[ABORT_QUEUE] = 1'b0;
        end else begin
            abort_active[ABORT_QUEUE] = 1'b1;
        end
    endfunction

    task automatic drive_abort_first();
        int p = abort_round % 2;
        int length = (abort_round == 0) ? 8 : (abort_round == 1) ? 1 : 2;
        int kept = (abort_round == 0) ? 48 / 8 : ABORT_NODES;
        if (abort_valid) begin
            // The broadcast lasts one cycle, and abort_active follows it
            abort_valid = 1'b0;
            abort_active[ABORT_QUEUE] = 1'b1;
        end
        case (abort_phase)
            0: begin
                // Rows up to the row budget, none in round 2
                if (abort_round == 2) begin
                    abort_phase = 4;
                end else begin
                    if (!fq_valid && free_entries.size() > 0) request_row(abort_round, p);
                    if (fq_valid && cycle - abort_last_ar >= 20
                        && (row_beats_out[p] + fq_beats > ROW_BEATS || row_bursts_out(p) >= ROW_NODES)) begin
                        abort_phase = 1;
                        abort_since = cycle;
                    end
                end
            end
            1: begin
                // Reads of queue 1 on client 0 until one waits
                if (!sreq_valid[0]) begin
                    request_stream(0, p, length, OPEN_QUEUE);
                    open_ask_at[sreq_addr[0]] = cycle;
                end else if (cycle - abort_last_ar >= 20) begin
                    if (abort_round == 0 && (open_beats > 80 || open_beats + length <= 80))
                        fail($sformatf("round 0: reads of running queues stopped at %0d stream beats", open_beats));
                    if (abort_round == 1 && open_nodes != STREAM_NODES)
                        fail($sformatf("round 1: reads of running queues stopped at %0d nodes", open_nodes));
                    abort_phase = 2;
                    abort_since = cycle;
                    abort_taken = 0;
                end
            end
            2: begin
                // Reads of queue 5 on clients 1 and 2 while queue 1 waits
                for (int c = 1; c < 3; c++) begin
                    if (!sreq_valid[c] && abort_taken + abort_ask_at.size() < kept) begin
                        request_stream(c, p, length, ABORT_QUEUE);
                        abort_ask_at[sreq_addr[c]] = cycle;
                        mark_abort();
                    end
                end
                if (abort_taken == kept) begin
                    abort_phase = 3;
                    abort_since = cycle;
                    request_stream(1, p, length, ABORT_QUEUE);
                    abort_ask_at[sreq_addr[1]] = cycle;
                    abort_active[ABORT_QUEUE] = 1'b1;
                end else if (cycle - abort_since > 200) begin
                    fail($sformatf("round %0d: %0d of %0d reads of the aborting queue went out", abort_round, abort_taken,
                                   kept));
                    abort_phase = 5;
                end
            end
            3: begin
                // The next read of queue 5 waits while nothing returns
                if (cycle - abort_since >= ABORT_WAIT) begin
                    if (!sreq_valid[0] || !sreq_valid[1])
                        fail($sformatf("round %0d: a read went past the full budget", abort_round));
                    $display("abort_first round %0d, port %0d: running queues held %0d stream beats in %0d nodes, %0d reads of the aborting queue at worst %0d cycles after request (bound %0d), peak %0d stream beats",
                             abort_round, p, open_beats, open_nodes, abort_taken, abort_worst, ABORT_AR_BOUND,
                             max_stream_beats[p]);
                    abort_phase = 5;
                end
            end
            4: begin
                // Pairs asked in the same cycle, the aborting one on another client each time
                if (!sreq_valid[0] && !sreq_valid[1] && !sreq_valid[2] && cycle - abort_last_ar >= 4) begin
                    if (pair_count > 0 && !pair_abort_seen) fail("round 2: read of the aborting queue never left");
                    if (pair_count == PRIORITY_PAIRS) begin
                        $display("abort_first round 2: %0d pairs, the aborting queue's read first in each", pair_count);
                        abort_phase = 5;
                    end else begin
                        int c_abort = pair_count % 3;
                        int c_open = (pair_count + 1 + pair_count / 3 % 2) % 3;
                        pair_abort_seen = 0;
                        abort_taken = pair_count;
                        request_stream(c_open, 0, length, OPEN_QUEUE);
                        open_ask_at[sreq_addr[c_open]] = cycle;
                        pair_open_addr = sreq_addr[c_open];
                        request_stream(c_abort, 0, length, ABORT_QUEUE);
                        abort_ask_at[sreq_addr[c_abort]] = cycle;
                        pair_abort_addr = sreq_addr[c_abort];
                        mark_abort();
                        pair_count++;
                    end
                end
            end
            default: begin
                // Drain and start the next round
                if (!fq_valid && expect_land.size() == 0 && streams_done == streams_sent
                    && !sreq_valid[0] && !sreq_valid[1] && !sreq_valid[2]) begin
                    abort_rounds_done++;
                    abort_round++;
                    abort_phase = 0;
                    abort_since = cycle;
                    abort_taken = 0;
                    abort_worst = 0;
                    open_beats  = 0;
                    open_nodes  = 0;
                    abort_active = '0;
                    if (abort_round == ABORT_ROUNDS) begin
                        abort_test  = 0;
                        num_rows    = rows_sent;
                        num_streams = streams_sent;
                    end
                end
            end
        endcase
    endtask

    // Orphans in the address stages
    //
    // Each round fills port 0 with 4 KB rows up to its row budget and its
    // burst queue, so that the next row on port 0 waits in the split
    // register for row room that comes back only after ROW_LATENCY cycles.
    // Five more rows then sit in A0 to A4. In round 0 the split register
    // holds a row whose first 32 beats went to port 1 and whose last 32 wait
    // for port 0, and it and the rows in A3 and A1 become orphans while
    // the 4 KB rows in A4, A2 and A0 stay live. In round 1 a live row waits in
    // the split register and the five rows behind it become orphans. Every
    // beat of an orphan that was not issued must be reported on drop_*
    // within STAGE_DROP_BOUND cycles of the marking.
    localparam int STAGE_DROP_BOUND = 40;
    localparam int STAGE_ROUNDS = 2;
    localparam int STAGE_FILL = 8;

    bit     stage_test = 0;
    int     stage_round = 0;
    int     stage_phase = 0;
    int     stage_rounds_done = 0;
    int     stage_sent = 0;
    longint stage_since = 0;
    int     stage_entry_of[6];
    int     stage_marked[$];
    int     stage_expect[$];
    int     stage_worst = 0;
    int     stage_dropped_rows = 0;

    function automatic bit stage_orphan_slot(int k);
        // k counts the rows after the fill, 0 for the split register
        if (stage_round == 0) return (k % 2 == 0);
        return (k > 0);
    endfunction

    task automatic drive_stage_orphans();
        case (stage_phase)
            0: begin
                if (!fq_valid && stage_sent < STAGE_FILL + 6 && free_entries.size() > 0) begin
                    int k = stage_sent - STAGE_FILL;
                    if (k < 0) request_row(0, 0, -1);
                    else if (k == 0 && stage_round == 0) request_row(1, 1, 0);
                    else if (stage_orphan_slot(k)) request_row(0, k % 2, -1);
                    else request_row(0, 0, -1);
                    if (k >= 0) stage_entry_of[k] = fq_entry;
                    stage_sent++;
                end
                if (stage_sent == STAGE_FILL + 6 && !fq_valid) begin
                    stage_phase = 1;
                    stage_since = cycle;
                end else if (cycle - stage_since > 3000) begin
                    fail($sformatf("orphan_stages round %0d: rows not taken", stage_round));
                    stage_phase = 3;
                end
            end
            1: begin
                // Settle, check that the stages are full, then mark
                if (cycle - stage_since == 30) begin
                    int e;
                    // Stage occupancy is read from the design only to confirm the setup
                    if (!(u_dut.a0_valid_reg && u_dut.a1_valid_reg && u_dut.a2_valid_reg && u_dut.a3_valid_reg
                          && u_dut.a4_valid_reg && u_dut.split_valid_reg) || row_beats_out[0] != ROW_BEAT_LIMIT)
                        fail($sformatf("orphan_stages round %0d: stages not full behind a full port 0", stage_round));
                    for (int k = 0; k < 6; k++) begin
                        if (!stage_orphan_slot(k)) continue;
                        e = stage_entry_of[k];
                        entry_orphan[e] = 1'b1;
                        orphans_marked++;
                        stage_marked.push_back(e);
                        // The split row of round 0 has its first page's 32 beats issued
                        stage_expect.push_back((k == 0 && stage_round == 0) ? entry_total[e] - 32 : entry_total[e]);
                    end
                    stage_phase = 2;
                    stage_since = cycle;
                end
            end
            2: begin
                bit all_dropped = 1;
                foreach (stage_marked[i]) begin
                    // A fully dropped row is done and its counts are cleared
                    if (entry_dropped[stage_marked[i]] != stage_expect[i] && entry_left[stage_marked[i]] != 0)
                        all_dropped = 0;
                end
                if (all_dropped) begin
                    if (cycle - stage_since > stage_worst) stage_worst = int'(cycle - stage_since);
                    stage_dropped_rows += stage_marked.size();
                    stage_phase = 3;
                end else if (cycle - stage_since > STAGE_DROP_BOUND) begin
                    fail($sformatf("orphan_stages round %0d: orphan rows in the address stages not dropped within %0d cycles",
                                   stage_round, STAGE_DROP_BOUND));
                    stage_phase = 3;
                end
            end
            default: begin
                if (!fq_valid && expect_land.size() == 0) begin
                    $display("orphan_stages round %0d: %0d orphans marked, %0d rows dropped so far, the last at worst %0d cycles after the marking (bound %0d)",
                             stage_round, stage_marked.size(), stage_dropped_rows, stage_worst, STAGE_DROP_BOUND);
                    stage_rounds_done++;
                    stage_round++;
                    stage_phase = 0;
                    stage_sent  = 0;
                    stage_since = cycle;
                    stage_marked.delete();
                    stage_expect.delete();
                    if (stage_round == STAGE_ROUNDS) begin
                        stage_test = 0;
                        num_rows   = rows_sent;
                    end
                end
            end
        endcase
    endtask

    // Drive at the falling edge
    task automatic drive();
        // Memory side
        for (int p = 0; p < 2; p++) begin
            if (s_r[p]) begin
                int k = r_pick[p];
                bursts[p][k].sent++;
                if (bursts[p][k].row) row_beats_out[p]--;
                else stream_beats_out[p]--;
                if (bursts[p][k].sent == bursts[p][k].len) begin
                    bursts[p].delete(k);
                    bursts_out[p]--;
                end
                r_hold[p] = 0;
            end
            arready[p] = ($urandom_range(99) < arready_pct);
            if (!r_hold[p]) begin
                rvalid[p] = 1'b0;
                if ($urandom_range(99) < rvalid_pct) begin
                    int k = pick_burst(p);
                    if (k >= 0) begin
                        longint unsigned a = bursts[p][k].addr + 64 * bursts[p][k].sent;
                        r_pick[p] = k;
                        r_hold[p] = 1;
                        rvalid[p] = 1'b1;
                        rid[p]    = bursts[p][k].id;
                        rdata[p]  = mem_beat(a);
                        rresp[p]  = mem_resp(a);
                        rlast[p]  = (bursts[p][k].sent + 1 == bursts[p][k].len);
                    end
                end
            end
            l_hold[p] = ($urandom_range(99) < hold_pct);
        end

        // Row requests, some of which become orphans a little later, in
        // groups as when several queues abort together
        if (s_fq) begin
            fq_valid = 1'b0;
            rows_sent++;
            if ($urandom_range(99) < orphan_pct) orphan_at[fq_entry] = cycle + $urandom_range(60);
        end
        if (orphan_pct > 0 && cycle % 97 == 0) begin
            for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
                if (orphan_at[e] >= 0 && orphan_at[e] <= cycle + 40 && entry_left[e] > 0 && !entry_orphan[e]) begin
                    entry_orphan[e] = 1'b1;
                    orphans_marked++;
                end
            end
        end
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            if (orphan_at[e] >= 0 && orphan_at[e] <= cycle && entry_left[e] > 0 && !entry_orphan[e]) begin
                entry_orphan[e] = 1'b1;
                orphans_marked++;
            end
        end
        if (geo_test) drive_geometry();
        if (!fq_valid && rows_sent < num_rows && free_entries.size() > 0 && (geo_test ? geo_next >= 0 && !geo_fresh
                                                                          : $urandom_range(99) < fq_pct)) begin
            int j = geo_test ? geo_next : $urandom_range(num_jobs - 1);
            request_row(j, -1);
        end

        // Stream requests
        for (int c = 0; c < 3; c++) begin
            if (s_sq[c]) sreq_valid[c] = 1'b0;
            if (!sreq_valid[c] && streams_sent < num_streams && stream_out[c].size() < 64 && $urandom_range(99) < stream_pct)
                request_stream(c, -1, 0, 0);
        end

        if (reserve_test) drive_reserve();
        if (abort_test) drive_abort_first();
        if (stage_test) drive_stage_orphans();
    endtask

    // One row request of job j, on the given read port unless port is -1
    task automatic request_row(int j, int port, int last_port = -1);
        int e = free_entries.pop_front();
        longint unsigned row = pick_row(j);
        longint unsigned addr = jobs[j].base + row * jobs[j].stride;
        int beats;
        int chunk;
        longint unsigned first;
        while ((port >= 0 && port_of(addr) != port)
               || (last_port >= 0 && port_of(addr + row_bytes(jobs[j].fmt, jobs[j].dim) - 1) != last_port)) begin
            row  = pick_row(j);
            addr = jobs[j].base + row * jobs[j].stride;
        end
        beats = (int'(addr[5:0]) + row_bytes(jobs[j].fmt, jobs[j].dim) + 63) / 64;
        chunk = $urandom_range(`LG_NUM_CHUNKS - 1);
        first = addr & ~64'd63;
        if ((first >> 12) != ((first + 64 * (beats - 1)) >> 12)) crossing_rows++;
        fq_valid = 1'b1;
        fq_entry = e;
        fq_table    = jobs[j].table_id[`LG_TABLE_W-1:0];
        fq_gen_slot = jobs[j].slot[0];
        fq_row   = row[31:0];
        fq_chunk = chunk;
        fq_beats = beats;
        geo_pending = j;
        geo_next = -1;
        entry_left[e] = beats;
        entry_job[e] = j;
        entry_total[e] = beats;
        entry_dropped[e] = 0;
        for (int k = 0; k < beats; k++) begin
            longint unsigned beat_addr = first + 64 * k;
            land_t l;
            l.addr  = beat_addr;
            l.beats = beats;
            l.port  = port_of(beat_addr);
            expect_land[land_key(e, (chunk * 2 + k) % `LG_LAND_BEATS)] = l;
        end
        beats_expected += beats;
    endtask

    // One stream read on a random page, of the given port unless port is -1
    task automatic request_stream(int c, int port, int length, int queue);
        int t;
        int beats = length > 0 ? length : $urandom_range(8, 1);
        longint unsigned page = STREAM_REGION | ({$urandom, $urandom} & 64'h0000_00FF_FFFF_F000);
        int first = $urandom_range(64 - beats);
        while (port >= 0 && port_of(page) != port) page = STREAM_REGION | ({$urandom, $urandom} & 64'h0000_00FF_FFFF_F000);
        do t = $urandom_range(255); while (stream_out[c].exists(t));
        sreq_valid[c] = 1'b1;
        sreq_addr[c]  = page + 64 * first;
        sreq_beats[c] = beats;
        sreq_tag[c]   = t;
        sreq_queue[c] = queue;
        stream_out[c][t] = '{addr: page + 64 * first, beats: beats, got: 0, asked: cycle};
        streams_sent++;
    endtask

    function automatic longint unsigned pick_row(int j);
        longint unsigned r = {$urandom, $urandom} % jobs[j].rows;
        // Ends of the table are worth a visit
        case ($urandom_range(9))
            0: r = 0;
            1: r = jobs[j].rows - 1;
            default: ;
        endcase
        return r;
    endfunction

    // Scenarios
    function automatic void setup();
        stream_lat_min = -1;
        num_rows    = 3000;
        num_streams = 1500;
        lat_min     = 5;
        lat_max     = 200;
        arready_pct = 80;
        rvalid_pct  = 85;
        hold_pct    = 5;
        fq_pct      = 60;
        stream_pct  = 20;
        err_period  = 0;
        max_cycles  = 400000;
        reset_at    = -1;
        num_jobs    = 0;
        case (test_name)
            "corners": begin
                // Dimension 4 and 1,024 in every format, offsets that put rows
                // across beats and 4 KB pages
                for (int fmt = 0; fmt < 6; fmt++) begin
                    for (int d = 0; d < 2; d++) begin
                        int dim = d ? 1024 : 4;
                        int bytes = row_bytes(fmt, dim);
                        set_job(num_jobs, fmt, dim, 64'h10_0000_0000 * (num_jobs + 1) + 4096 - 12,
                                bytes + 4 * (num_jobs % 5), 64'd1 << 20);
                        num_jobs++;
                    end
                end
            end
            "huge": begin
                // 2^32-row tables with large strides
                set_job(0, `LG_FMT_FP32, 1024, 64'h0000_1000_0000_0040, 64'hFFFF_FFFC, 64'h1_0000_0000);
                set_job(1, `LG_FMT_BF16, 128, 64'h0000_0000_0000_0FF0, 64'h8000_0004, 64'h1_0000_0000);
                set_job(2, `LG_FMT_INT4, 1020, 64'h7FFF_0000_0000_0ff8, 64'h1234_5674, 64'h1_0000_0000);
                set_job(3, `LG_FMT_INT8, 256, 64'h0000_0000_0000_0004, 64'h0001_0004, 64'h1_0000_0000);
                num_jobs = 4;
            end
            "cap": begin
                // Slow memory and long rows fill the 512-beat and node budgets
                set_job(0, `LG_FMT_FP32, 1024, 64'h20_0000_0000, 4100, 64'd1 << 24);
                set_job(1, `LG_FMT_FP32, 1024, 64'h30_0000_0000, 4096, 64'd1 << 24);
                set_job(2, `LG_FMT_FP8, 4, 64'h40_0000_0000, 8, 64'd1 << 24);
                num_jobs    = 3;
                lat_min     = 300;
                lat_max     = 600;
                fq_pct      = 100;
                stream_pct  = 30;
                num_rows    = 1500;
                num_streams = 800;
            end
            "orphan": begin
                // Slow AR acceptance keeps rows queued, so many orphans are
                // marked with some of their bursts issued and some not
                set_job(0, `LG_FMT_FP32, 1024, 64'h70_0000_0000 + 4096 - 64, 4100, 64'd1 << 20);
                set_job(1, `LG_FMT_INT8, 256, 64'h80_0000_0000 + 8, 268, 64'd1 << 20);
                set_job(2, `LG_FMT_BF16, 128, 64'h90_0000_0000 + 4, 256, 64'd1 << 20);
                num_jobs    = 3;
                arready_pct = 25;
                fq_pct      = 100;
                orphan_pct  = 30;
                err_period  = 40;
            end
            "progress": begin
                // Progress bounds, with AR always taken, a beat offered in
                // every cycle once a burst's 150 to 200 cycles of latency have
                // passed, no landing stall, and orphans as in the orphan test.
                // Rows and stream reads come at about half of the ports'
                // beat rate, because the memory picks a random ID for each
                // beat and so can starve one ID for thousands of cycles when
                // a port is full.
                set_job(0, `LG_FMT_FP32, 1024, 64'h70_0000_0000 + 4096 - 64, 4100, 64'd1 << 20);
                set_job(1, `LG_FMT_INT8, 256, 64'h80_0000_0000 + 8, 268, 64'd1 << 20);
                set_job(2, `LG_FMT_BF16, 128, 64'h90_0000_0000 + 4, 256, 64'd1 << 20);
                num_jobs    = 3;
                lat_min     = 150;
                lat_max     = 200;
                arready_pct = 100;
                rvalid_pct  = 100;
                hold_pct    = 0;
                fq_pct      = 4;
                stream_pct  = 3;
                num_rows    = 1000;
                num_streams = 300;
                orphan_pct  = 30;
                lg_fetch_port_progress_pkg::return_bound = RETURN_BOUND;
                lg_fetch_port_progress_pkg::abort_bound  = ABORT_BOUND;
            end
            "geometry": begin
                for (int j = 0; j < 8; j++) begin
                    int fmt = $urandom_range(5);
                    int dim = 4 * $urandom_range(64, 1);
                    if (fmt == `LG_FMT_INT4 && dim % 8 != 0) dim += 4;
                    set_job(j, fmt, dim, 64'h1_0000_0000 * (j + 1), row_bytes(fmt, dim), 64'd1 << 20);
                end
                num_jobs    = 8;
                geo_test    = 1;
                arready_pct = 40;
                num_rows    = 1500;
            end
            "stream_reserve": begin
                // Eight-beat rows on port 0, then one-beat rows on port 1,
                // none across 4 KB. Stream reads answer far sooner than rows.
                set_job(0, `LG_FMT_FP32, 128, 64'hA0_0000_0000, 512, 64'd1 << 20);
                set_job(1, `LG_FMT_FP8, 4, 64'hB0_0000_0000, 64, 64'd1 << 20);
                num_jobs       = 2;
                reserve_test   = 1;
                lat_min        = ROW_LATENCY;
                lat_max        = ROW_LATENCY;
                stream_lat_min = 200;
                stream_lat_max = 300;
                arready_pct    = 100;
                rvalid_pct     = 100;
                hold_pct       = 0;
                fq_pct         = 0;
                stream_pct     = 0;
                num_rows       = 100000;
                num_streams    = 100000;
            end
            "abort_first": begin
                set_job(0, `LG_FMT_FP32, 128, 64'hA0_0000_0000, 512, 64'd1 << 20);
                set_job(1, `LG_FMT_FP8, 4, 64'hB0_0000_0000, 64, 64'd1 << 20);
                num_jobs       = 2;
                abort_test     = 1;
                lat_min        = ROW_LATENCY;
                lat_max        = ROW_LATENCY;
                arready_pct    = 100;
                rvalid_pct     = 100;
                hold_pct       = 0;
                fq_pct         = 0;
                stream_pct     = 0;
                num_rows       = 100000;
                num_streams    = 100000;
            end
            "orphan_stages": begin
                // 4 KB rows, one page each, and rows that start half way into a page
                set_job(0, `LG_FMT_FP32, 1024, 64'hC0_0000_0000, 4096, 64'd1 << 20);
                set_job(1, `LG_FMT_FP32, 1024, 64'hD0_0000_0000 + 2048, 4096, 64'd1 << 20);
                num_jobs    = 2;
                stage_test  = 1;
                lat_min     = ROW_LATENCY;
                lat_max     = ROW_LATENCY;
                arready_pct = 100;
                rvalid_pct  = 100;
                hold_pct    = 0;
                fq_pct      = 0;
                stream_pct  = 0;
                num_rows    = 100000;
                num_streams = 0;
            end
            "errors": begin
                set_job(0, `LG_FMT_BF16, 128, 64'h50_0000_0000 + 36, 260, 64'd1 << 20);
                set_job(1, `LG_FMT_INT8, 100, 64'h60_0000_0000 + 8, 108, 64'd1 << 20);
                num_jobs   = 2;
                err_period = 13;
            end
            default: begin
                // Random mix, and for the reset test a reset in mid-traffic
                if (test_name == "reset") reset_at = 3000;
                for (int j = 0; j < 8; j++) begin
                    int fmt = $urandom_range(5);
                    int dim = 4 * $urandom_range(256, 1);
                    if (fmt == `LG_FMT_INT4 && dim % 8 != 0) dim += 4;
                    set_job(j, fmt, dim, 64'h1_0000_0000 * (j + 1) + 4 * $urandom_range(2000),
                            row_bytes(fmt, dim) + 4 * $urandom_range(100), 64'd1 << $urandom_range(32, 4));
                end
                num_jobs   = 8;
                hold_pct   = 15;
                err_period = 50;
            end
        endcase
        if (stream_lat_min < 0) begin
            stream_lat_min = lat_min;
            stream_lat_max = lat_max;
        end
    endfunction

    // Main
    initial begin
        if (!$value$plusargs("test=%s", test_name)) test_name = "random";
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        abort_valid  = 1'b0;
        abort_queue  = '0;
        abort_active = '0;
        entry_orphan = '0;
        entry_nofill = '0;
        fq_valid     = 1'b0;
        for (int p = 0; p < 2; p++) begin
            arready[p]       = 1'b0;
            rvalid[p]        = 1'b0;
            l_hold[p]        = 1'b0;
            r_hold[p]        = 0;
            row_beats_out[p] = 0;
            max_row_beats[p] = 0;
            stream_beats_out[p] = 0;
            max_stream_beats[p] = 0;
            bursts_out[p]    = 0;
            max_bursts[p]    = 0;
            ar_count[p]      = 0;
            hold_run[p]      = 0;
        end
        for (int c = 0; c < 3; c++) begin
            sreq_valid[c] = 1'b0;
            sreq_queue[c] = '0;
        end
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            free_entries.push_back(e);
            orphan_at[e]     = -1;
            entry_dropped[e] = 0;
        end
        geo_wr_valid = 1'b0;
        setup();
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        for (int j = 0; j < num_jobs; j++) begin
            @(negedge clk);
            write_geometry(j);
        end
        @(negedge clk);
        geo_wr_valid = 1'b0;
        if (reset_at > 0) begin
            run_traffic(reset_at);
            reset_in_traffic();
        end
        run_traffic(-1);
        repeat (20) @(negedge clk);
        finish_checks();
    end

    task automatic run_traffic(longint stop_at);
        while (cycle < max_cycles) begin
            @(negedge clk);
            cycle++;
            drive();
            if (stop_at >= 0 && cycle >= stop_at) break;
            if (stop_at < 0 && rows_sent == num_rows && streams_sent == num_streams && expect_land.size() == 0
                && streams_done == num_streams && !fq_valid) break;
        end
    endtask

    // Reset in mid-traffic with garbage on every input. The memory is reset
    // with the engine and forgets its bursts. A row and three stream reads
    // are requested in the first cycle after reset.
    task automatic reset_in_traffic();
        if (bursts[0].size() + bursts[1].size() == 0 || rows_done == 0)
            fail("reset test: no traffic in flight at the reset");
        $display("reset at cycle %0d with %0d bursts outstanding and %0d rows landed",
                 cycle, bursts[0].size() + bursts[1].size(), rows_done);
        rst_n = 1'b0;
        repeat (4) begin
            @(negedge clk);
            cycle++;
            fq_valid = $urandom_range(1);
            fq_entry = $urandom;
            fq_table    = $urandom;
            fq_gen_slot = $urandom;
            fq_row   = $urandom;
            fq_chunk = $urandom;
            fq_beats = $urandom_range(65, 1);
            for (int c = 0; c < 3; c++) begin
                sreq_valid[c] = $urandom_range(1);
                sreq_addr[c]  = {$urandom, $urandom};
                sreq_beats[c] = $urandom_range(8, 1);
                sreq_tag[c]   = $urandom;
                sreq_queue[c] = $urandom;
            end
            for (int p = 0; p < 2; p++) begin
                arready[p] = $urandom_range(1);
                rvalid[p]  = $urandom_range(1);
                rid[p]     = $urandom;
                rlast[p]   = $urandom_range(1);
                rresp[p]   = $urandom;
                l_hold[p]  = $urandom_range(1);
            end
        end

        // Model state after reset
        for (int p = 0; p < 2; p++) begin
            bursts[p].delete();
            r_hold[p]        = 0;
            rvalid[p]        = 1'b0;
            row_beats_out[p] = 0;
            stream_beats_out[p] = 0;
            bursts_out[p]    = 0;
        end
        expect_land.delete();
        free_entries.delete();
        for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
            free_entries.push_back(e);
            entry_orphan[e]  = 1'b0;
            orphan_at[e]     = -1;
            entry_dropped[e] = 0;
        end
        for (int c = 0; c < 3; c++) begin
            stream_out[c].delete();
            sreq_valid[c] = 1'b0;
        end
        fq_valid     = 1'b0;
        rows_sent    = 0;
        rows_done    = 0;
        streams_sent = 0;
        streams_done = 0;

        @(negedge clk);
        cycle++;
        rst_n = 1'b1;
        begin
            int saved_fq = fq_pct;
            int saved_stream = stream_pct;
            fq_pct     = 100;
            stream_pct = 100;
            drive();
            fq_pct     = saved_fq;
            stream_pct = saved_stream;
        end
        if (!(fq_valid && sreq_valid[0] && sreq_valid[1] && sreq_valid[2]))
            fail("reset test: first cycle after reset carries no request");
    endtask

    task automatic finish_checks();
        if (cycle >= max_cycles) fail($sformatf("timeout: %0d beats and %0d streams missing", expect_land.size(), num_streams - streams_done));
        for (int p = 0; p < 2; p++) begin
            if (bursts[p].size() != 0) fail($sformatf("port %0d: %0d bursts never returned", p, bursts[p].size()));
        end
        // Every node and ID back in its pool
        if (u_dut.u_port0.node_free_reg !== {256{1'b1}} || u_dut.u_port1.node_free_reg !== {256{1'b1}})
            fail("read nodes not all free at the end");
        for (int i = 0; i < 64; i++) begin
            if (u_dut.u_port0.id_count_reg[i] != 0 || u_dut.u_port1.id_count_reg[i] != 0)
                fail($sformatf("ID %0d still holds bursts", i));
        end
        if (u_dut.u_port0.row_nodes_reg != 0 || u_dut.u_port1.row_nodes_reg != 0
            || u_dut.u_port0.row_beats_reg != 0 || u_dut.u_port1.row_beats_reg != 0)
            fail("row budgets not back to zero");
        if (u_dut.u_port0.stream_beats_reg != 0 || u_dut.u_port1.stream_beats_reg != 0
            || u_dut.u_port0.nodes_used_reg != 0 || u_dut.u_port1.nodes_used_reg != 0)
            fail("stream budgets or node counts not back to zero");
        $display("%s: %0d rows (%0d across 4 KB), %0d landing beats, %0d stream reads, %0d bursts, %0d cycles",
                 test_name, rows_done, crossing_rows, beats_landed, streams_done, ar_count[0] + ar_count[1], cycle);
        $display("peak per port: %0d/%0d row beats, %0d/%0d stream beats, %0d/%0d bursts outstanding",
                 max_row_beats[0], max_row_beats[1], max_stream_beats[0], max_stream_beats[1], max_bursts[0],
                 max_bursts[1]);
        if (test_name == "progress") begin
            $display("progress: node return %0d cycles at worst (bound %0d), orphan %0d cycles at worst (bound %0d)",
                     lg_fetch_port_progress_pkg::return_worst, RETURN_BOUND, lg_fetch_port_progress_pkg::abort_worst,
                     ABORT_BOUND);
            if (lg_fetch_port_progress_pkg::abort_worst == 0) fail("no orphan had a burst queued or in flight");
        end
        if (geo_test) begin
            $display("geometry: %0d rows taken while another slot was written (%0d of the same table, %0d of the same slot)",
                     geo_races, geo_races_table, geo_races_slot);
            $display("geometry: %0d of %0d slots rewritten ahead of their next row while rows of other slots were in flight",
                     geo_rewrites_busy, geo_rewrites);
            if (geo_races_table == 0 || geo_races_slot == 0) fail("geometry test: a write beside a row request was never seen");
            if (geo_rewrites_busy == 0) fail("geometry test: no slot was rewritten while rows of other slots were in flight");
        end
        if (test_name == "stream_reserve" && reserve_issued_all != RESERVE_ROUNDS * STREAM_NODES)
            fail($sformatf("stream_reserve: %0d of %0d stream ARs seen", reserve_issued_all, RESERVE_ROUNDS * STREAM_NODES));
        if (test_name == "cap" && (max_row_beats[0] < ROW_BEAT_LIMIT - 63 || max_row_beats[1] < ROW_BEAT_LIMIT - 63))
            fail("the cap test did not reach the 256-beat row limit");
        if (test_name == "orphan_stages" && (stage_rounds_done != STAGE_ROUNDS || stage_dropped_rows != 8))
            fail($sformatf("orphan_stages: %0d of %0d rounds done, %0d orphan rows dropped", stage_rounds_done, STAGE_ROUNDS,
                           stage_dropped_rows));
        if (test_name == "abort_first" && abort_rounds_done != ABORT_ROUNDS)
            fail($sformatf("abort_first: %0d of %0d rounds done", abort_rounds_done, ABORT_ROUNDS));
        // Every row beat that was read has landed, so no dropped beat was read
        if (orphan_pct > 0) begin
            if (row_ar_beats != beats_landed) fail($sformatf("%0d row beats read and %0d landed", row_ar_beats, beats_landed));
            $display("orphans: %0d marked, %0d rows with dropped bursts (%0d also with issued ones), %0d beats dropped",
                     orphans_marked, rows_dropped, rows_part_dropped, beats_dropped);
            if (rows_dropped == 0) fail("no orphan burst was dropped");
            // The progress test is too lightly loaded to be sure of one
            if (rows_part_dropped == 0 && test_name == "orphan") fail("no row had both issued and dropped bursts");
        end
        $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
        if (errors != 0) $fatal(1, "%0d errors", errors);
        $finish;
    endtask

endmodule
