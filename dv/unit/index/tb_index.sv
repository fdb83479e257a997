`include "lg_defines.vh"

// Unit testbench for lg_index with behavioural memory, tracker, assembly and output
module tb_index;

    localparam int LANES = `LG_NUM_LANES;
    localparam int NUM_JOBS = `LG_NUM_JOBS;

    localparam int BAG_GRANTED = 1;
    localparam int BAG_FRAMED = 2;
    localparam int BAG_ENDED = 3;
    localparam int BAG_STOPPED = 4;
    localparam int BAG_DROPPED = 5;

    logic clk;
    logic rst_n = 1'b0;

    initial begin
        clk = 1'b0;
        forever #5 clk = ~clk;
    end

    // DUT ports
    logic                             abort_valid;
    logic [       `LG_NUM_QUEUES-1:0] abort_mask;
    logic [       `LG_NUM_QUEUES-1:0] index_q_busy;
    logic                             jctx_valid;
    logic [            `LG_JOB_W-1:0] jctx_job;
    logic [             `LG_XI_W-1:0] jctx_info;
    logic [         `LG_NUM_JOBS-1:0] job_valid;
    logic                             bag_valid;
    logic                             bag_ready;
    logic [            `LG_JOB_W-1:0] bag_job;
    logic [            `LG_BAG_W-1:0] bag_num;
    logic [       `LG_NUM_QUEUES-1:0] q_frame_en = '1;
    logic                             unstage_valid;
    logic [          `LG_QUEUE_W-1:0] unstage_queue;
    logic [          `LG_QUEUE_W-1:0] si_req_queue;
    logic                             si_req_valid;
    logic                             si_req_ready;
    logic [           `LG_ADDR_W-1:0] si_req_addr;
    logic [          `LG_BEATS_W-1:0] si_req_beats;
    logic [         `LG_SR_TAG_W-1:0] si_req_tag;
    logic                             sr_valid;
    logic [      `LG_SR_CLIENT_W-1:0] sr_client;
    logic [         `LG_SR_TAG_W-1:0] sr_tag;
    logic [           `LG_DATA_W-1:0] sr_data;
    logic [                      1:0] sr_resp;
    logic                             sr_last;
    logic                             lk_valid;
    logic                             lk_ready;
    logic [            `LG_JOB_W-1:0] lk_job;
    logic [           `LG_LANE_W-1:0] lk_lane;
    logic                             lk_bank;
    logic [            `LG_WIN_W-1:0] lk_slot;
    logic [          `LG_TABLE_W-1:0] lk_table;
    logic                             lk_gen_slot;
    logic [            `LG_ROW_W-1:0] lk_row;
    logic [          `LG_BEATS_W-1:0] lk_beats;
    logic                             win_valid;
    logic [           `LG_LANE_W-1:0] win_lane;
    logic [            `LG_WIN_W-1:0] win_slot;
    logic                             win_end;
    logic [                     31:0] win_weight;
    logic [                      5:0] win_offset;
    logic [         `LG_BAGLEN_W-1:0] win_count;
    logic [             `LG_EC_W-1:0] win_cause;
    logic [                      1:0] win_resp;
    logic [            `LG_POS_W-1:0] win_pos;
    logic                             frm_valid;
    logic [           `LG_LANE_W-1:0] frm_lane;
    logic [            `LG_JOB_W-1:0] frm_job;
    logic [            `LG_BAG_W-1:0] frm_bag;
    logic                             frm_bank;
    logic [        `LG_NUM_LANES-1:0] win_retire;
    logic [        `LG_NUM_LANES-1:0] lane_stop;
    logic [      2*`LG_NUM_LANES-1:0] lane_bank_idle;
    logic                             lane_free_valid;
    logic [           `LG_LANE_W-1:0] lane_free_lane;

    initial begin
        abort_valid = 1'b0;
        abort_mask = '0;
        jctx_valid = 1'b0;
        jctx_job = '0;
        jctx_info = '0;
        job_valid = '0;
        bag_valid = 1'b0;
        bag_job = '0;
        bag_num = '0;
        unstage_valid = 1'b0;
        unstage_queue = '0;
        si_req_ready = 1'b0;
        sr_valid = 1'b0;
        sr_client = '0;
        sr_tag = '0;
        sr_data = '0;
        sr_resp = '0;
        sr_last = 1'b0;
        lk_ready = 1'b0;
        win_retire = '0;
        lane_stop = '0;
        lane_bank_idle = '1;
        lane_free_valid = 1'b0;
        lane_free_lane = '0;
    end

    lg_index u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .index_q_busy   (index_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_info),
        .job_valid      (job_valid),
        .bag_valid      (bag_valid),
        .bag_ready      (bag_ready),
        .bag_job        (bag_job),
        .bag_num        (bag_num),
        .q_frame_en     (q_frame_en),
        .unstage_valid  (unstage_valid),
        .unstage_queue  (unstage_queue),
        .si_req_valid   (si_req_valid),
        .si_req_ready   (si_req_ready),
        .si_req_addr    (si_req_addr),
        .si_req_beats   (si_req_beats),
        .si_req_tag     (si_req_tag),
        .si_req_queue   (si_req_queue),
        .sr_valid       (sr_valid),
        .sr_client      (sr_client),
        .sr_tag         (sr_tag),
        .sr_data        (sr_data),
        .sr_resp        (sr_resp),
        .sr_last        (sr_last),
        .lk_valid       (lk_valid),
        .lk_ready       (lk_ready),
        .lk_job         (lk_job),
        .lk_lane        (lk_lane),
        .lk_bank        (lk_bank),
        .lk_slot        (lk_slot),
        .lk_table       (lk_table),
        .lk_gen_slot    (lk_gen_slot),
        .lk_row         (lk_row),
        .lk_beats       (lk_beats),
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
        .lane_free_valid(lane_free_valid),
        .lane_free_lane (lane_free_lane)
    );

    // Knobs, in percent and cycles
    int                 p_req_ready = 90;
    int                 p_lk_ready = 80;
    int                 p_retire = 60;
    int                 p_beat = 85;
    int                 p_foreign = 10;
    int                 p_grant = 80;
    int                 lat_min = 4;
    int                 lat_max = 60;
    int                 free_delay_max = 12;
    bit                 hold_free = 1'b0;
    bit                 grant_at_release = 1'b0;
    logic   [LANES-1:0] stop_request;
    logic   [LANES-1:0] stop_level;
    logic   [`LG_NUM_QUEUES-1:0] abort_request;
    bit                 unstage_request;
    logic   [`LG_QUEUE_W-1:0] unstage_request_queue = '0;
    bit                 hold_lane               [   LANES];
    bit                 hold_job                [NUM_JOBS];

    initial begin
        stop_request = '0;
        stop_level = '0;
        abort_request = '0;
        unstage_request = 1'b0;
    end

    longint             cycle;
    int                 errors = 0;
    bit                 debug = 1'b0;
    string              test_name;

    initial begin
        cycle = 0;
    end

    function automatic void fail(string msg);
        errors++;
        if (errors <= 20) begin
            $display("ERROR [%0d] %s", cycle, msg);
        end
    endfunction

    // Memory
    byte unsigned       mem       [longint unsigned];
    bit           [1:0] beat_err  [longint unsigned];
    int                 beat_delay[longint unsigned];

    function automatic void mem_write(longint unsigned addr, longint unsigned value, int bytes);
        for (int i = 0; i < bytes; i++) begin
            mem[addr+longint'(i)] = value[8*i+:8];
        end
    endfunction

    function automatic longint unsigned mem_read(longint unsigned addr, int bytes);
        longint unsigned value = 0;
        for (int i = 0; i < bytes; i++) begin
            if (mem.exists(addr + longint'(i))) begin
                value[8*i+:8] = mem[addr+longint'(i)];
            end
        end
        return value;
    endfunction

    function automatic longint mem_read_signed(longint unsigned addr, int bytes);
        longint unsigned value = mem_read(addr, bytes);
        if (bytes == 4) begin
            return longint'({{32{value[31]}}, value[31:0]});
        end
        return longint'(value);
    endfunction

    function automatic bit [1:0] err_at(longint unsigned addr);
        if (beat_err.exists(addr >> 6)) begin
            return beat_err[addr>>6];
        end
        return 2'd0;
    endfunction

    // Jobs
    typedef struct {
        bit              idx64;
        logic [1:0]      pool;
        logic [1:0]      oob;
        longint unsigned pad;
        int              table_id;
        bit              gen;
        longint unsigned idx_base;
        longint unsigned off_base;
        longint unsigned wgt_base;
        longint unsigned num_idx;
        longint unsigned bags;
        longint unsigned tbl_base;
        longint unsigned rows;
        int              dim;
        int              fmt;
        longint unsigned stride;
    } job_t;

    job_t jobs[NUM_JOBS];

    // Job slots as lg_queue keeps them. An admission writes the slot's
    // context on the clock edge at which its valid bit rises, and a
    // completion or the end of an abort clears the valid bit.
    logic [`LG_XI_W-1:0] admit_info[$];
    int                  admit_job [$];
    int                  retire_job_q[$];

    always @(posedge clk) begin
        jctx_valid <= 1'b0;
        if (jctx_valid) begin
            job_valid[jctx_job] <= 1'b1;
        end
        if (retire_job_q.size() != 0) begin
            automatic int j = retire_job_q.pop_front();
            job_valid[j] <= 1'b0;
        end
        if (admit_job.size() != 0) begin
            jctx_valid <= 1'b1;
            jctx_job   <= `LG_JOB_W'(admit_job.pop_front());
            jctx_info  <= admit_info.pop_front();
        end
    end

    task automatic retire_job(int j);
        retire_job_q.push_back(j);
        wait (!job_valid[j]);
    endtask

    // A slot that still holds a job is retired first
    task automatic apply_job(int j);
        job_t                spec = jobs[j];
        logic [`LG_XI_W-1:0] info = '0;
        info[`LG_XI_IDX_BASE+:64]       = spec.idx_base;
        info[`LG_XI_OFF_BASE+:64]       = spec.off_base;
        info[`LG_XI_WGT_BASE+:64]       = spec.wgt_base;
        info[`LG_XI_PAD+:64]            = spec.pad;
        info[`LG_XI_NUM_IDX+:32]        = spec.num_idx[31:0];
        info[`LG_XI_TBL_ROWS+:33]       = spec.rows[32:0];
        info[`LG_XI_TBL_DIM+:11]        = spec.dim[10:0];
        info[`LG_XI_TBL_FMT+:3]         = spec.fmt[2:0];
        info[`LG_XI_BASE_LO+:6]         = spec.tbl_base[5:0];
        info[`LG_XI_STRIDE_LO+:6]       = spec.stride[5:0];
        info[`LG_XI_TABLE+:`LG_TABLE_W] = spec.table_id[`LG_TABLE_W-1:0];
        info[`LG_XI_GEN_SLOT]           = spec.gen;
        info[`LG_XI_IDX64]              = spec.idx64;
        info[`LG_XI_POOL+:2]            = spec.pool;
        info[`LG_XI_OOB+:2]             = spec.oob;
        if (job_valid[j]) begin
            retire_job(j);
        end
        admit_info.push_back(info);
        admit_job.push_back(j);
        wait (job_valid[j]);
    endtask

    // Every array of job slot j lies in the 4 GB window (j + 1) << 32
    task automatic new_job(int j, bit idx64, logic [1:0] pool, logic [1:0] oob, longint unsigned pad,
                          longint unsigned rows);
        longint unsigned window = (longint'(j) + 1) << 32;
        int              w = idx64 ? 8 : 4;
        jobs[j].idx64    = idx64;
        jobs[j].pool     = pool;
        jobs[j].oob      = oob;
        jobs[j].pad      = pad;
        jobs[j].table_id = $urandom_range(0, 63);
        jobs[j].gen      = 1'($urandom_range(0, 1));
        jobs[j].off_base = window + 64'h10000 + w * $urandom_range(0, 2047);
        jobs[j].idx_base = window + 64'h100000 + w * $urandom_range(0, 2047);
        jobs[j].wgt_base = window + 64'h1000000 + 4 * $urandom_range(0, 2047);
        jobs[j].tbl_base = {$urandom(), $urandom()};
        jobs[j].rows     = rows;
        jobs[j].fmt      = $urandom_range(0, 5);
        jobs[j].dim      = 4 * $urandom_range(1, 256);
        jobs[j].stride   = 4 * $urandom_range(1, 1 << 20);
        jobs[j].num_idx  = 0;
        jobs[j].bags     = 0;
    endtask

    // Lays out bags from their lengths and index values, with random weights
    task automatic build_bags(int j, int lens[$], longint vals[$]);
        job_t            spec = jobs[j];
        int              w = spec.idx64 ? 8 : 4;
        longint unsigned pos = 0;
        for (int b = 0; b <= lens.size(); b++) begin
            mem_write(spec.off_base + w * b, pos, w);
            if (b < lens.size()) begin
                pos += longint'(lens[b]);
            end
        end
        for (int i = 0; i < vals.size(); i++) begin
            mem_write(spec.idx_base + w * i, longint'(vals[i]), w);
            mem_write(spec.wgt_base + 4 * i, 64'($urandom()), 4);
        end
        jobs[j].num_idx = longint'(vals.size());
        jobs[j].bags    = longint'(lens.size());
        apply_job(j);
    endtask

    task automatic set_offset(int j, longint unsigned b, longint value);
        mem_write(jobs[j].off_base + (jobs[j].idx64 ? 8 : 4) * b, value, jobs[j].idx64 ? 8 : 4);
    endtask

    function automatic int row_bytes(int fmt, int dim);
        case (3'(fmt))
            `LG_FMT_FP32: return 4 * dim;
            `LG_FMT_BF16, `LG_FMT_FP16: return 2 * dim;
            `LG_FMT_FP8: return dim;
            `LG_FMT_INT8: return 8 + dim;
            default: return 8 + dim / 2;
        endcase
    endfunction

    // Expected window items of a bag
    typedef struct {
        bit              is_end;
        longint unsigned row;
        int              beats;
        bit [31:0]       weight;
        int              offset;
        int              count;
        logic [`LG_EC_W-1:0] cause;
        logic [1:0]      resp;
        longint          pos;
    } item_t;

    function automatic item_t end_item(int count, logic [`LG_EC_W-1:0] cause, logic [1:0] resp, longint pos);
        item_t it;
        it.is_end = 1'b1;
        it.count  = count;
        it.cause  = cause;
        it.resp   = resp;
        it.pos    = pos;
        it.row    = 0;
        it.beats  = 0;
        it.weight = 0;
        it.offset = 0;
        return it;
    endfunction

    typedef item_t item_q_t[$];

    function automatic item_q_t expect_bag(int j, longint unsigned b);
        item_q_t               q;
        job_t                  spec = jobs[j];
        int                    w = spec.idx64 ? 8 : 4;
        longint unsigned       a0 = spec.off_base + w * b;
        longint unsigned       a1 = a0 + longint'(w);
        bit              [1:0] e0 = err_at(a0);
        bit              [1:0] e1 = err_at(a1);
        longint                first;
        longint                last;
        int                    rows = 0;
        if (e0[1] || e1[1]) begin
            q.push_back(end_item(0, `LG_EC_INDEX_READ, e0[1] ? e0 : e1, 0));
            return q;
        end
        first = mem_read_signed(a0, w);
        last  = mem_read_signed(a1, w);
        if (first < 0 || last < first || last > longint'(spec.num_idx) || last - first > 65535) begin
            q.push_back(end_item(0, `LG_EC_MALFORMED, 0, 0));
            return q;
        end
        for (longint i = first; i < last; i++) begin
            longint unsigned       ia = spec.idx_base + w * i;
            longint unsigned       wa = spec.wgt_base + 4 * i;
            bit              [1:0] ei = err_at(ia);
            bit              [1:0] ew = err_at(wa);
            longint                value;
            item_t                 it;
            longint unsigned       address;
            if (ei[1]) begin
                q.push_back(end_item(rows, `LG_EC_INDEX_READ, ei, 0));
                return q;
            end
            if (spec.pool == `LG_POOL_WSUM && ew[1]) begin
                q.push_back(end_item(rows, `LG_EC_INDEX_READ, ew, 0));
                return q;
            end
            value = mem_read_signed(ia, w);
            if ($unsigned(value) == spec.pad) begin
                continue;
            end
            if (value < 0 || $unsigned(value) >= spec.rows) begin
                if (spec.oob == `LG_OOB_ERROR) begin
                    q.push_back(end_item(rows, `LG_EC_OOB, 0, i - first));
                    return q;
                end else if (spec.oob == `LG_OOB_SKIP) begin
                    continue;
                end
                value = (value < 0) ? 0 : longint'(spec.rows - 1);
            end
            it.is_end = 1'b0;
            it.row    = $unsigned(value);
            address   = spec.tbl_base + it.row * spec.stride;
            it.offset = int'(address % 64);
            it.beats  = (it.offset + row_bytes(spec.fmt, spec.dim) + 63) / 64;
            it.weight = (spec.pool == `LG_POOL_WSUM) ? 32'(mem_read(wa, 4)) : 32'h3F800000;
            it.count  = 0;
            it.cause  = 0;
            it.resp   = 0;
            it.pos    = 0;
            q.push_back(it);
            rows++;
        end
        q.push_back(end_item(rows, `LG_EC_NONE, 0, 0));
        return q;
    endfunction

    // Bag bookkeeping
    typedef struct {
        int              job;
        longint unsigned bag;
    } grant_t;

    grant_t grant_q    [$];
    grant_t withdrawn_q[$];
    int     withdraw_queue = -1;
    bit     respect_cap = 1'b1;
    int     bag_state  [longint unsigned];
    longint grant_cycle[longint unsigned];

    function automatic longint unsigned bag_key(int j, longint unsigned b);
        return (longint'(j) << 40) | b;
    endfunction

    task automatic grant_bags(int j, longint unsigned first, longint unsigned count);
        grant_t g;
        for (longint unsigned b = first; b < first + count; b++) begin
            g.job = j;
            g.bag = b;
            grant_q.push_back(g);
        end
    endtask

    // Lane view
    item_t           lane_exp         [         LANES] [$];
    bit              lane_active      [         LANES];
    bit              lane_done        [         LANES];
    bit              lane_stopped     [         LANES];
    bit              lane_freed       [         LANES];
    bit              lane_bank        [         LANES];
    int              left_waiters     [         LANES] [2];
    bit              hold_bank        [         LANES] [2];
    int              frames_over_waiters = 0;
    int              lane_late_rows   [         LANES];
    int              lane_job         [         LANES];
    longint unsigned lane_bag         [         LANES];
    int              lane_next_slot   [         LANES];
    int              open_q           [         LANES] [$];
    longint          free_at          [         LANES];
    int              max_open         [         LANES];
    longint          last_framed_grant[`LG_NUM_QUEUES];
    longint          frames = 0;
    longint          lookups = 0;
    longint          ends = 0;

    // Stream reads in flight
    typedef struct {
        longint unsigned addr;
        int              beats;
        int              sent;
        int              tag;
        longint          ready_at;
    } sreq_t;

    sreq_t           sreqs                [$];
    longint unsigned requested_beats      [longint unsigned];

    // Statistics for the rate and staging checks
    longint          rate_cycles;
    longint          rate_lookups;
    int              max_staged_ready;

    initial begin
        rate_cycles = 0;
        rate_lookups = 0;
        max_staged_ready = 0;
    end

    function automatic int owner_queue(longint unsigned addr);
        longint unsigned window = addr >> 32;
        int              job = int'(window) - 1;
        return job / 2;
    endfunction

    // Rows still open when the lane leaves its window stay waiters of the
    // lane's bank until the walk drops them
    function automatic void leave_window(int l);
        foreach (open_q[l][i]) begin
            if (open_q[l][i] >= 256) begin
                left_waiters[l][lane_bank[l]]++;
            end
        end
        open_q[l].delete();
    endfunction

    function automatic void stop_lane(int l);
        if (lane_active[l] && !lane_done[l] && !lane_stopped[l]) begin
            lane_stopped[l]                              = 1'b1;
            lane_late_rows[l]                            = 0;
            bag_state[bag_key(lane_job[l], lane_bag[l])] = BAG_STOPPED;
            leave_window(l);
            free_at[l] = cycle + longint'($urandom_range(1, free_delay_max));
        end
    endfunction

    function automatic void on_frame(int l, int j, longint unsigned b);
        longint unsigned key = bag_key(j, b);
        if (lane_active[l] && !(lane_done[l] || lane_stopped[l])) begin
            fail($sformatf("lane %0d framed while its bag runs", l));
        end
        if (lane_active[l] && (!lane_freed[l] || open_q[l].size() != 0)) begin
            fail($sformatf("lane %0d framed before it was freed", l));
        end
        if (frm_bank == lane_bank[l]) begin
            fail($sformatf("lane %0d framed again in bank %0d", l, frm_bank));
        end
        if (left_waiters[l][frm_bank] != 0) begin
            fail($sformatf("lane %0d framed into bank %0d with %0d waiters outstanding", l, frm_bank,
                           left_waiters[l][frm_bank]));
        end
        if (left_waiters[l][!frm_bank] != 0) begin
            frames_over_waiters++;
        end
        lane_bank[l] = frm_bank;
        if (!bag_state.exists(key)) begin
            fail($sformatf("frame of bag %0d of job %0d that was never granted", b, j));
        end else if (bag_state[key] != BAG_GRANTED) begin
            fail($sformatf("frame of bag %0d of job %0d in state %0d", b, j, bag_state[key]));
        end
        if (grant_cycle.exists(key)) begin
            if (grant_cycle[key] <= last_framed_grant[j/2]) begin
                fail($sformatf("bag %0d of job %0d framed out of grant order in its queue", b, j));
            end
            last_framed_grant[j/2] = grant_cycle[key];
        end
        bag_state[key]    = BAG_FRAMED;
        lane_active[l]    = 1'b1;
        lane_done[l]      = 1'b0;
        lane_stopped[l]   = 1'b0;
        lane_freed[l]     = 1'b0;
        lane_job[l]       = j;
        lane_bag[l]       = b;
        lane_next_slot[l] = 0;
        free_at[l]        = -1;
        lane_exp[l]       = expect_bag(j, b);
        frames++;
    endfunction

    function automatic void on_window();
        int    l = int'(win_lane);
        item_t exp;
        if (!lane_active[l] || lane_done[l]) begin
            fail($sformatf("window message on lane %0d with no bag", l));
            return;
        end
        if (win_slot != lane_next_slot[l][`LG_WIN_W-1:0]) begin
            fail($sformatf("lane %0d slot %0d, expected %0d", l, win_slot, lane_next_slot[l] % 64));
        end
        lane_next_slot[l]++;
        if (lane_stopped[l]) begin
            if (win_end) begin
                fail($sformatf("end marker on lane %0d after its stop", l));
            end else begin
                left_waiters[l][lane_bank[l]]++;
                lane_late_rows[l]++;
                if (lane_late_rows[l] > 1) begin
                    fail($sformatf("lane %0d issued %0d rows after its stop", l, lane_late_rows[l]));
                end
            end
        end else begin
            if (open_q[l].size() >= 64) begin
                fail($sformatf("lane %0d opened a 65th window slot", l));
            end
            open_q[l].push_back(int'(win_slot) | (win_end ? 0 : 256));
            if (open_q[l].size() > max_open[l]) begin
                max_open[l] = open_q[l].size();
            end
        end
        if (lane_exp[l].size() == 0) begin
            fail($sformatf("lane %0d sent more than its bag holds", l));
            return;
        end
        exp = lane_exp[l].pop_front();
        if (win_end) begin
            if (lk_valid) begin
                fail("lookup valid with an end marker");
            end
            if (!exp.is_end) begin
                fail($sformatf(
                     "lane %0d job %0d bag %0d ended early (cause %0d count %0d pos %0d), expected row %0d",
                     l,
                     lane_job[l],
                     lane_bag[l],
                     win_cause,
                     win_count,
                     win_pos,
                     exp.row
                     ));
                lane_exp[l].delete();
            end else if (int'(win_count) != exp.count || win_cause != exp.cause || win_resp != exp.resp ||
                         longint'(win_pos) != exp.pos) begin
                fail($sformatf(
                     "lane %0d job %0d bag %0d end count %0d cause %0d resp %0d pos %0d, expected %0d %0d %0d %0d",
                     l,
                     lane_job[l],
                     lane_bag[l],
                     win_count,
                     win_cause,
                     win_resp,
                     win_pos,
                     exp.count,
                     exp.cause,
                     exp.resp,
                     exp.pos
                     ));
            end
            if (!lane_stopped[l]) begin
                lane_done[l]                                 = 1'b1;
                bag_state[bag_key(lane_job[l], lane_bag[l])] = BAG_ENDED;
                free_at[l]                                   = cycle + longint'($urandom_range(1, free_delay_max));
            end
            ends++;
        end else begin
            if (!(lk_valid && lk_ready)) begin
                fail("row window slot without a lookup");
            end
            if (lk_lane != win_lane || lk_slot != win_slot) begin
                fail("lookup and window name different slots");
            end
            if (lk_bank != lane_bank[l]) begin
                fail($sformatf("lane %0d lookup in bank %0d, framed in bank %0d", l, lk_bank, lane_bank[l]));
            end
            if (exp.is_end) begin
                fail($sformatf(
                     "lane %0d job %0d bag %0d issued row %0d past its end (expected end count %0d cause %0d)",
                     l,
                     lane_job[l],
                     lane_bag[l],
                     lk_row,
                     exp.count,
                     exp.cause
                     ));
                lane_exp[l].push_front(exp);
            end else if (lk_row != exp.row[31:0] || int'(lk_beats) != exp.beats || win_weight != exp.weight ||
                         int'(win_offset) != exp.offset) begin
                fail($sformatf(
                     "lane %0d job %0d bag %0d row %0d beats %0d weight %h offset %0d, expected %0d %0d %h %0d",
                     l,
                     lane_job[l],
                     lane_bag[l],
                     lk_row,
                     lk_beats,
                     win_weight,
                     win_offset,
                     exp.row,
                     exp.beats,
                     exp.weight,
                     exp.offset
                     ));
            end
            if (int'(lk_job) != lane_job[l] || lk_table != jobs[lane_job[l]].table_id[5:0] ||
                lk_gen_slot != jobs[lane_job[l]].gen) begin
                fail("lookup job, table or generation slot wrong");
            end
            lookups++;
        end
    endfunction

    // Testbench models, all on the clock edge the design samples
    always @(posedge clk) begin
        int free_pick;
        bit all_busy;
        if (!rst_n) begin
            sreqs.delete();
            sr_valid        <= 1'b0;
            si_req_ready    <= 1'b0;
            lk_ready        <= 1'b0;
            win_retire      <= '0;
            lane_bank_idle  <= '1;
            lane_free_valid <= 1'b0;
            lane_stop       <= '0;
            stop_level = '0;
            abort_valid <= 1'b0;
            if (grant_at_release && grant_q.size() != 0) begin
                if (!bag_valid) begin
                    automatic grant_t g = grant_q.pop_front();
                    bag_valid <= 1'b1;
                    bag_job   <= g.job[`LG_JOB_W-1:0];
                    bag_num   <= g.bag[31:0];
                end
            end else if (!grant_at_release) begin
                bag_valid <= 1'b0;
            end
            for (int l = 0; l < LANES; l++) begin
                open_q[l].delete();
                lane_exp[l].delete();
                lane_active[l] = 1'b0;
                free_at[l]     = -1;
            end
        end else begin
            cycle++;

            // Grants; like lg_queue, a paused queue's refused grant is taken back
            if (bag_valid && bag_ready) begin
                automatic longint unsigned key = bag_key(int'(bag_job), longint'(bag_num));
                bag_state[key]   = (abort_valid && abort_mask[bag_job[4:1]]) ? BAG_DROPPED : BAG_GRANTED;
                grant_cycle[key] = cycle;
                bag_valid <= 1'b0;
            end else if (bag_valid && withdraw_queue == int'(bag_job[4:1])) begin
                automatic grant_t g;
                g.job = int'(bag_job);
                g.bag = longint'(bag_num);
                withdrawn_q.push_back(g);
                bag_valid <= 1'b0;
            end
            if ((!bag_valid || bag_ready) && grant_q.size() != 0 && $urandom_range(1, 100) <= p_grant &&
                (!respect_cap || queue_staged(grant_q[0].job / 2) < 8)) begin
                automatic grant_t g = grant_q.pop_front();
                bag_valid <= 1'b1;
                bag_job   <= g.job[`LG_JOB_W-1:0];
                bag_num   <= g.bag[31:0];
            end

            if (debug) begin
                if (si_req_valid && si_req_ready)
                    $display("[%0d] req %h beats %0d tag %h", cycle, si_req_addr, si_req_beats, si_req_tag);
                if (sr_valid && sr_client == `LG_SR_INDEX)
                    $display(
                        "[%0d] rsp tag %h resp %0d last %0d data %h", cycle, sr_tag, sr_resp, sr_last, sr_data[127:0]
                    );
                if (frm_valid) $display("[%0d] frame lane %0d job %0d bag %0d", cycle, frm_lane, frm_job, frm_bag);
                if (bag_valid && bag_ready) $display("[%0d] grant job %0d bag %0d", cycle, bag_job, bag_num);
                if (win_valid)
                    $display(
                        "[%0d] win lane %0d slot %0d end %0d row %0d count %0d cause %0d",
                        cycle,
                        win_lane,
                        win_slot,
                        win_end,
                        lk_row,
                        win_count,
                        win_cause
                    );
            end

            // Framing and window traffic
            if (frm_valid) begin
                on_frame(int'(frm_lane), int'(frm_job), longint'(frm_bag));
            end
            if (win_valid) begin
                on_window();
            end else if (lk_valid && lk_ready) begin
                fail("lookup taken without its window slot");
            end

            // Stops and abort as the design sees them this edge
            for (int l = 0; l < LANES; l++) begin
                if (lane_stop[l] && !(frm_valid && int'(frm_lane) == l)) begin
                    stop_lane(l);
                end
                if (abort_valid && lane_active[l] && abort_mask[lane_job[l]>>1]) begin
                    stop_lane(l);
                end
            end
            if (abort_valid) begin
                foreach (bag_state[key]) begin
                    if (bag_state[key] == BAG_GRANTED && abort_mask[int'(key>>40)>>1]) begin
                        bag_state[key] = BAG_DROPPED;
                    end
                end
            end
            // Like lg_assemble, a stop stays up until the lane's next frame message
            for (int l = 0; l < LANES; l++) begin
                if (frm_valid && int'(frm_lane) == l) begin
                    stop_level[l] = 1'b0;
                end
                if (stop_request[l]) begin
                    stop_level[l] = 1'b1;
                end
            end
            lane_stop <= stop_level;
            stop_request = '0;
            abort_valid <= (abort_request != 0);
            abort_mask  <= abort_request;
            abort_request = '0;

            // Give-back: the queue's staged bags are dropped and granted again later
            if (unstage_valid) begin
                foreach (bag_state[key]) begin
                    if (bag_state[key] == BAG_GRANTED && (int'(key >> 40) >> 1) == int'(unstage_queue)) begin
                        bag_state.delete(key);
                    end
                end
            end
            unstage_valid <= unstage_request;
            unstage_queue <= unstage_request_queue;
            unstage_request = 1'b0;

            // Stream-read requests
            if (si_req_valid && si_req_ready) begin
                automatic sreq_t r;
                r.addr     = si_req_addr;
                r.beats    = int'(si_req_beats);
                r.sent     = 0;
                r.tag      = int'(si_req_tag);
                r.ready_at = cycle + longint'($urandom_range(lat_min, lat_max));
                for (int k = 0; k < r.beats; k++) begin
                    if (beat_delay.exists((r.addr >> 6) + longint'(k))) begin
                        r.ready_at += longint'(beat_delay[(r.addr>>6)+longint'(k)]);
                    end
                end
                if (r.addr[5:0] != 0) begin
                    fail("stream read not 64-byte aligned");
                end
                if (r.beats < 1 || r.beats > 8) begin
                    fail("stream read length out of range");
                end
                if ((r.addr >> 12) != ((r.addr + 64 * r.beats - 1) >> 12)) begin
                    fail("stream read crosses 4 KB");
                end
                foreach (sreqs[i]) begin
                    if (sreqs[i].tag == r.tag) begin
                        fail($sformatf("tag %h reused while in flight", r.tag));
                    end
                end
                if (int'(si_req_queue) != owner_queue(r.addr)) begin
                    fail($sformatf("stream read at %h names queue %0d, expected %0d", r.addr, si_req_queue,
                                   owner_queue(r.addr)));
                end
                sreqs.push_back(r);
                requested_beats[r.addr>>6] = 1;
            end
            si_req_ready <= ($urandom_range(1, 100) <= p_req_ready);

            // Stream-read responses, in any order between requests
            begin
                automatic int eligible[$];
                foreach (sreqs[i]) begin
                    if (sreqs[i].ready_at <= cycle) begin
                        eligible.push_back(i);
                    end
                end
                if (eligible.size() != 0 && $urandom_range(1, 100) <= p_beat) begin
                    automatic int                      i = eligible[$urandom_range(0, eligible.size()-1)];
                    automatic longint unsigned         a = sreqs[i].addr + 64 * sreqs[i].sent;
                    automatic logic            [511:0] data;
                    for (int k = 0; k < 8; k++) begin
                        data[64*k+:64] = mem_read(a + 8 * k, 8);
                    end
                    sr_valid  <= 1'b1;
                    sr_client <= `LG_SR_INDEX;
                    sr_tag    <= sreqs[i].tag[7:0];
                    sr_data   <= data;
                    sr_resp   <= err_at(a);
                    sr_last   <= (sreqs[i].sent + 1 == sreqs[i].beats);
                    sreqs[i].sent++;
                    if (sreqs[i].sent == sreqs[i].beats) begin
                        sreqs.delete(i);
                    end
                end else if ($urandom_range(1, 100) <= p_foreign) begin
                    sr_valid  <= 1'b1;
                    sr_client <= ($urandom_range(0, 1) == 0) ? `LG_SR_QUEUE : `LG_SR_UPDATE;
                    sr_tag    <= 8'($urandom());
                    sr_data   <= {16{$urandom()}};
                    sr_resp   <= 2'($urandom());
                    sr_last   <= 1'($urandom());
                end else begin
                    sr_valid <= 1'b0;
                end
            end

            // Every read in flight belongs to a queue that reports itself busy
            foreach (sreqs[i]) begin
                automatic int q = owner_queue(sreqs[i].addr);
                if (!index_q_busy[q]) begin
                    fail($sformatf("queue %0d not busy with a stream read in flight at %h", q, sreqs[i].addr));
                end
            end

            // Tracker back-pressure
            lk_ready <= ($urandom_range(1, 100) <= p_lk_ready);

            // Window retirement in slot order
            begin
                automatic logic [LANES-1:0] retire;
                automatic logic [2*LANES-1:0] bank_idle;
                for (int l = 0; l < LANES; l++) begin
                    automatic bit held = hold_lane[l] || (lane_active[l] && hold_job[lane_job[l]]);
                    automatic int draw = $urandom_range(1, 100);
                    retire[l] = 1'b0;
                    if (open_q[l].size() != 0 && !held && !hold_bank[l][lane_bank[l]] && draw <= p_retire) begin
                        void'(open_q[l].pop_front());
                        retire[l] = 1'b1;
                    end
                end
                win_retire <= retire;

                // Left waiters come back as drops, one per lane and bank at most
                for (int l = 0; l < LANES; l++) begin
                    for (int k = 0; k < 2; k++) begin
                        if (left_waiters[l][k] != 0 && !hold_bank[l][k] && $urandom_range(1, 100) <= p_retire) begin
                            left_waiters[l][k]--;
                        end
                    end
                end
                for (int l = 0; l < LANES; l++) begin
                    for (int k = 0; k < 2; k++) begin
                        automatic bit live_rows = 1'b0;
                        if (k == int'(lane_bank[l])) begin
                            foreach (open_q[l][i]) begin
                                if (open_q[l][i] >= 256) begin
                                    live_rows = 1'b1;
                                end
                            end
                        end
                        bank_idle[2*l+k] = (left_waiters[l][k] == 0) && !live_rows;
                    end
                end
                lane_bank_idle <= bank_idle;
            end

            // Result taken, lane handed back
            free_pick = -1;
            if (!hold_free) begin
                for (int l = 0; l < LANES; l++) begin
                    if (free_pick < 0 && free_at[l] >= 0 && free_at[l] <= cycle) begin
                        free_pick = l;
                    end
                end
            end
            if (free_pick >= 0) begin
                lane_free_valid <= 1'b1;
                lane_free_lane  <= free_pick[`LG_LANE_W-1:0];
                free_at[free_pick]    = -1;
                lane_freed[free_pick] = 1'b1;
                leave_window(free_pick);
            end else begin
                lane_free_valid <= 1'b0;
            end

            // Lookup rate while every lane holds a bag
            all_busy = 1'b1;
            for (int l = 0; l < LANES; l++) begin
                if (!lane_active[l] || lane_done[l] || lane_stopped[l]) begin
                    all_busy = 1'b0;
                end
            end
            if (all_busy) begin
                rate_cycles++;
                if (lk_valid && lk_ready) begin
                    rate_lookups++;
                end
            end

            // Granted bags waiting for a lane with their first index block already asked for
            begin
                automatic int staged_ready = 0;
                foreach (bag_state[key]) begin
                    if (bag_state[key] == BAG_GRANTED) begin
                        automatic int              j = int'(key >> 40);
                        automatic longint unsigned b = key & 64'hFF_FFFF_FFFF;
                        automatic int              w = jobs[j].idx64 ? 8 : 4;
                        automatic longint          first = mem_read_signed(jobs[j].off_base + w * b, w);
                        if (requested_beats.exists((jobs[j].idx_base + w * first) >> 6)) begin
                            staged_ready++;
                        end
                    end
                end
                if (staged_ready > max_staged_ready) begin
                    max_staged_ready = staged_ready;
                end
            end
        end
    end

    // Test helpers
    // Job slots are left as they are, so that a test can have a bag on offer
    // in the first cycle after reset
    task automatic do_reset(int cycles);
        rst_n <= 1'b0;
        repeat (cycles) @(posedge clk);
        rst_n <= 1'b1;
        for (int q = 0; q < `LG_NUM_QUEUES; q++) begin
            last_framed_grant[q] = -1;
        end
        for (int l = 0; l < LANES; l++) begin
            lane_active[l]  = 1'b0;
            lane_done[l]    = 1'b0;
            lane_stopped[l] = 1'b0;
            lane_freed[l]   = 1'b1;
            lane_bank[l]    = 1'b0;
            left_waiters[l] = '{0, 0};
            free_at[l]      = -1;
            max_open[l]     = 0;
        end
    endtask

    function automatic bit all_settled();
        if (grant_q.size() != 0 || bag_valid || sreqs.size() != 0) begin
            return 1'b0;
        end
        foreach (bag_state[key]) begin
            if (bag_state[key] == BAG_GRANTED || bag_state[key] == BAG_FRAMED) begin
                return 1'b0;
            end
        end
        for (int l = 0; l < LANES; l++) begin
            if (lane_active[l] && (free_at[l] >= 0 || open_q[l].size() != 0)) begin
                return 1'b0;
            end
            if (left_waiters[l][0] != 0 || left_waiters[l][1] != 0) begin
                return 1'b0;
            end
        end
        return 1'b1;
    endfunction

    task automatic wait_settled(longint limit);
        longint start = cycle;
        while (!all_settled()) begin
            @(posedge clk);
            if (cycle - start > limit) begin
                fail("timeout waiting for every bag to end");
                foreach (bag_state[key]) begin
                    if (bag_state[key] == BAG_GRANTED || bag_state[key] == BAG_FRAMED) begin
                        $display("  job %0d bag %0d left in state %0d", key >> 40, key & 64'hFF_FFFF_FFFF,
                                 bag_state[key]);
                    end
                end
                return;
            end
        end
        repeat (20) @(posedge clk);
        if (index_q_busy != 0) begin
            fail($sformatf("index_q_busy %h after every bag ended", index_q_busy));
        end
    endtask

    function automatic int count_state(int state);
        int n = 0;
        foreach (bag_state[key]) begin
            if (bag_state[key] == state) begin
                n++;
            end
        end
        return n;
    endfunction

    // Bags of a queue granted and not yet framed; lg_queue offers no more than eight
    function automatic int queue_staged(int q);
        int n = 0;
        foreach (bag_state[key]) begin
            if (int'(key >> 40) / 2 == q && bag_state[key] == BAG_GRANTED) begin
                n++;
            end
        end
        return n;
    endfunction

    function automatic int count_job_state(int j, int state);
        int n = 0;
        foreach (bag_state[key]) begin
            if (int'(key >> 40) == j && bag_state[key] == state) begin
                n++;
            end
        end
        return n;
    endfunction

    function automatic int bag_state_of(int j, longint unsigned b);
        longint unsigned key = bag_key(j, b);
        return bag_state.exists(key) ? bag_state[key] : 0;
    endfunction

    // Uniform valid indices
    function automatic void random_valid(ref longint vals[$], input int n, input longint unsigned rows);
        for (int i = 0; i < n; i++) begin
            vals.push_back(longint'({$urandom(), $urandom()} % rows));
        end
    endfunction

    `include "tb_index_tests.svh"

    initial begin
        automatic int seed = 1;
        if (!$value$plusargs("TEST=%s", test_name)) begin
            test_name = "basic";
        end
        void'($value$plusargs("SEED=%d", seed));
        debug = $test$plusargs("DEBUG");
        void'($urandom(seed));
        for (int l = 0; l < LANES; l++) begin
            hold_lane[l]    = 1'b0;
            hold_bank[l][0] = 1'b0;
            hold_bank[l][1] = 1'b0;
        end
        for (int j = 0; j < NUM_JOBS; j++) begin
            hold_job[j] = 1'b0;
        end
        do_reset(5);
        run_test(test_name);
        if (errors == 0) begin
            $display("PASS %s (seed %0d): %0d frames, %0d lookups, %0d ends, %0d cycles", test_name, seed, frames,
                     lookups, ends, cycle);
        end else begin
            $display("FAIL %s (seed %0d): %0d errors", test_name, seed, errors);
        end
        $finish;
    end

endmodule
