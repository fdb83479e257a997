// Unit testbench for lg_queue with behavioral peers
`include "lg_defines.vh"

module tb_queue;

    localparam int NQ = `LG_NUM_QUEUES;
    localparam int NJ = `LG_NUM_JOBS;
    localparam int NT = `LG_NUM_TABLES;
    localparam int JI_W = `LG_JI_W;

    logic clk;
    logic rst_n = 1'b0;

    initial begin
        clk = 1'b0;
        forever #5 clk = !clk;
    end

    // DUT ports
    logic [  NQ*`LG_QCFG_W-1:0] q_cfg;
    logic [             NQ-1:0] q_sq_reset;
    logic [             NQ-1:0] q_cq_reset;
    logic                       q_cmd_valid;
    logic [    `LG_QUEUE_W-1:0] q_cmd_queue;
    logic [       `LG_QC_W-1:0] q_cmd_op;
    logic [    NQ*`LG_QS_W-1:0] q_state;
    logic [          NQ*16-1:0] q_sq_head;
    logic [          NQ*16-1:0] q_cq_tail;
    logic [           NQ*8-1:0] q_err_cause;
    logic [             NQ-1:0] q_quiet;
    logic [             NJ-1:0] q_job_busy;
    logic [             NQ-1:0] q_comp_pulse;
    logic                       q_err_pulse;
    logic                       q_abort_pulse;
    logic                       adm_valid;
    logic [    `LG_TABLE_W-1:0] adm_table;
    logic                       adm_slot;
    logic                       adm_defined;
    logic [       `LG_TD_W-1:0] adm_desc;
    logic                       rel_valid;
    logic [    `LG_TABLE_W-1:0] rel_table;
    logic                       rel_slot;
    logic                       abort_req_valid;
    logic [    `LG_QUEUE_W-1:0] abort_req_queue;
    logic                       abort_done_valid;
    logic [    `LG_QUEUE_W-1:0] abort_done_queue;
    logic [             NQ-1:0] queue_q_busy;
    logic                       jctx_valid;
    logic [      `LG_JOB_W-1:0] jctx_job;
    logic [           JI_W-1:0] jctx_info;
    logic [             NJ-1:0] job_valid;
    logic                       trk_init_done;
    logic                       fetch_init_done;
    logic                       upd_present;
    logic                       bag_valid;
    logic                       frm_valid;
    logic [      `LG_JOB_W-1:0] frm_job;
    logic                       bag_ready;
    logic [      `LG_JOB_W-1:0] bag_job;
    logic [      `LG_BAG_W-1:0] bag_num;
    logic [             NQ-1:0] q_frame_en;
    logic                       unstage_valid;
    logic [    `LG_QUEUE_W-1:0] unstage_queue;
    logic                       bag_done_valid;
    logic [      `LG_JOB_W-1:0] bag_done_job;
    logic                       bag_done_err;
    logic                       cmp_valid;
    logic                       cmp_ready;
    logic [    `LG_QUEUE_W-1:0] cmp_queue;
    logic [     `LG_ADDR_W-1:0] cmp_addr;
    logic [       `LG_CR_W-1:0] cmp_data;
    logic                       cmp_done_valid;
    logic [    `LG_QUEUE_W-1:0] cmp_done_queue;
    logic [                1:0] cmp_done_resp;
    logic                       ujob_valid;
    logic                       ujob_ready;
    logic [      `LG_JOB_W-1:0] ujob_job;
    logic                       ujob_done_valid;
    logic [      `LG_JOB_W-1:0] ujob_done_job;
    logic [                7:0] ujob_done_status;
    logic [`LG_UPD_COUNT_W-1:0] ujob_done_count;
    logic [`LG_UPD_COUNT_W-1:0] ujob_done_errors;
    logic                       sq_req_valid;
    logic                       sq_req_ready;
    logic [     `LG_ADDR_W-1:0] sq_req_addr;
    logic [    `LG_BEATS_W-1:0] sq_req_beats;
    logic [   `LG_SR_TAG_W-1:0] sq_req_tag;
    logic [    `LG_QUEUE_W-1:0] sq_req_queue;
    logic                       sr_valid;
    logic [`LG_SR_CLIENT_W-1:0] sr_client;
    logic [   `LG_SR_TAG_W-1:0] sr_tag;
    logic [     `LG_DATA_W-1:0] sr_data;
    logic [                1:0] sr_resp;
    logic                       sr_last;

    lg_queue dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .q_cfg           (q_cfg),
        .q_sq_reset      (q_sq_reset),
        .q_cq_reset      (q_cq_reset),
        .q_cmd_valid     (q_cmd_valid),
        .q_cmd_queue     (q_cmd_queue),
        .q_cmd_op        (q_cmd_op),
        .q_state         (q_state),
        .q_sq_head       (q_sq_head),
        .q_cq_tail       (q_cq_tail),
        .q_err_cause     (q_err_cause),
        .q_quiet         (q_quiet),
        .q_job_busy      (q_job_busy),
        .q_comp_pulse    (q_comp_pulse),
        .q_err_pulse     (q_err_pulse),
        .q_abort_pulse   (q_abort_pulse),
        .adm_valid       (adm_valid),
        .adm_table       (adm_table),
        .adm_slot        (adm_slot),
        .adm_defined     (adm_defined),
        .adm_desc        (adm_desc),
        .rel_valid       (rel_valid),
        .rel_table       (rel_table),
        .rel_slot        (rel_slot),
        .abort_req_valid (abort_req_valid),
        .abort_req_queue (abort_req_queue),
        .abort_done_valid(abort_done_valid),
        .abort_done_queue(abort_done_queue),
        .queue_q_busy    (queue_q_busy),
        .jctx_valid      (jctx_valid),
        .jctx_job        (jctx_job),
        .jctx_info       (jctx_info),
        .job_valid       (job_valid),
        .trk_init_done   (trk_init_done),
        .fetch_init_done (fetch_init_done),
        .upd_present     (upd_present),
        .frm_valid       (frm_valid),
        .frm_job         (frm_job),
        .bag_valid       (bag_valid),
        .bag_ready       (bag_ready),
        .bag_job         (bag_job),
        .bag_num         (bag_num),
        .q_frame_en      (q_frame_en),
        .unstage_valid   (unstage_valid),
        .unstage_queue   (unstage_queue),
        .bag_done_valid  (bag_done_valid),
        .bag_done_job    (bag_done_job),
        .bag_done_err    (bag_done_err),
        .cmp_valid       (cmp_valid),
        .cmp_ready       (cmp_ready),
        .cmp_queue       (cmp_queue),
        .cmp_addr        (cmp_addr),
        .cmp_data        (cmp_data),
        .cmp_done_valid  (cmp_done_valid),
        .cmp_done_queue  (cmp_done_queue),
        .cmp_done_resp   (cmp_done_resp),
        .ujob_valid      (ujob_valid),
        .ujob_ready      (ujob_ready),
        .ujob_job        (ujob_job),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job   (ujob_done_job),
        .ujob_done_status(ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors(ujob_done_errors),
        .sq_req_valid    (sq_req_valid),
        .sq_req_ready    (sq_req_ready),
        .sq_req_addr     (sq_req_addr),
        .sq_req_beats    (sq_req_beats),
        .sq_req_tag      (sq_req_tag),
        .sq_req_queue    (sq_req_queue),
        .sr_valid        (sr_valid),
        .sr_client       (sr_client),
        .sr_tag          (sr_tag),
        .sr_data         (sr_data),
        .sr_resp         (sr_resp),
        .sr_last         (sr_last)
    );

    bind lg_queue lg_queue_chk u_chk (.*);
    bind lg_queue lg_ujob_chk u_ujob_chk (.*);

    // ------------------------------------------------------------------
    // Test bookkeeping

    int              test_errors;
    int              passed;
    int              failed;
    longint unsigned cycle;
    string           test_name;

    task automatic fail(string msg);
        if (test_errors < 20) begin
            $display("  ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
        end
        test_errors++;
    endtask

    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------
    // Knobs (percent)

    int           p_sq_ready;
    int           p_bag_ready;
    int           p_cmp_ready;
    int           p_ujob_ready;
    int           p_bag_err;
    int           p_ustatus_err;
    int           sr_lat_max;
    int           bag_lat_max;
    int           cmp_lat_max;
    bit           cmp_hold;
    int           lanes;
    bit           hold_index;

    // ------------------------------------------------------------------
    // Memory with error addresses (64-byte beats)

    byte unsigned mem           [longint unsigned];
    bit           rd_err_beat   [longint unsigned];
    bit           wr_err_addr   [longint unsigned];

    function automatic byte unsigned mem_rd(longint unsigned address);
        if (mem.exists(address)) return mem[address];
        return 8'h00;
    endfunction

    // ------------------------------------------------------------------
    // Host view of the rings

    longint unsigned sq_base     [NQ];
    int              sq_log2     [NQ];
    int              sq_tail     [NQ];
    longint unsigned cq_base     [NQ];
    int              cq_log2     [NQ];
    int              cq_head     [NQ];
    int              weight      [NQ];
    bit              auto_consume[NQ];

    always_comb begin
        q_cfg = '0;
        for (int q = 0; q < NQ; q++) begin
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_BASE+:64] = sq_base[q];
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_LOG2+:5]  = 5'(sq_log2[q]);
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_TAIL+:16] = 16'(sq_tail[q]);
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_BASE+:64] = cq_base[q];
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_LOG2+:5]  = 5'(cq_log2[q]);
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_HEAD+:16] = 16'(cq_head[q]);
            q_cfg[q*`LG_QCFG_W+`LG_QCFG_WEIGHT+:4]   = 4'(weight[q]);
        end
    end

    function automatic logic [`LG_QS_W-1:0] state_of(int q);
        return q_state[q*`LG_QS_W+:`LG_QS_W];
    endfunction

    function automatic int sq_head_of(int q);
        return int'(q_sq_head[q*16+:16]);
    endfunction

    function automatic int cq_tail_of(int q);
        return int'(q_cq_tail[q*16+:16]);
    endfunction

    function automatic logic [7:0] cause_of(int q);
        return q_err_cause[q*8+:8];
    endfunction

    // ------------------------------------------------------------------
    // Descriptors and the expected outcome of every submitted job

    typedef struct {
        int unsigned op;
        int unsigned tbl;
        int unsigned flags;
        int unsigned pool;
        int unsigned oob;
        int unsigned opt;
        int unsigned tag;
        longint unsigned pad;
        int unsigned bags;
        int unsigned num_idx;
        longint unsigned idx_base;
        longint unsigned off_base;
        longint unsigned wgt_base;
        longint unsigned out_base;
        int unsigned out_stride;
        longint unsigned err_base;
        longint unsigned state_base;
        int unsigned lr;
        int unsigned eps;
    } desc_t;

    typedef struct {
        desc_t d;
        int queue;
        int seq;
        int cause;
        bit admitted;
        int job;
        int gen;
        int slot;
        int done;
        int errs;
        bit aborted;
        bit udone;
        int ustatus;
        int ucount;
        int uerrs;
        bit rec_seen;
        int rec_status;
        int rec_gen;
        bit cmp_done_seen;
    } tjob_t;

    tjob_t       tj            [int unsigned];
    int unsigned submitted     [NQ]           [$];
    int unsigned next_tag;
    int          rec_count     [NQ];
    int          issue_model   [NQ];
    int          last_admit_seq[NQ];

    function automatic logic [1023:0] pack_desc(desc_t d);
        logic [1023:0] v;
        v                           = '0;
        v[`LG_JD_OP+:8]             = 8'(d.op);
        v[`LG_JD_TABLE+:8]          = 8'(d.tbl);
        v[`LG_JD_FLAGS+:8]          = 8'(d.flags);
        v[`LG_JD_POOL+:2]           = 2'(d.pool);
        v[`LG_JD_OOB+:2]            = 2'(d.oob);
        v[`LG_JD_OPT]               = d.opt[0];
        v[`LG_JD_TAG+:32]           = d.tag;
        v[`LG_JD_PAD+:64]           = d.pad;
        v[`LG_JD_BAGS+:32]          = d.bags;
        v[`LG_JD_NUM_IDX+:32]       = d.num_idx;
        v[`LG_JD_IDX_BASE+:64]      = d.idx_base;
        v[`LG_JD_OFF_BASE+:64]      = d.off_base;
        v[`LG_JD_WGT_BASE+:64]      = d.wgt_base;
        v[`LG_JD_OUT_BASE+:64]      = d.out_base;
        v[`LG_JD_OUT_STRIDE+:32]    = d.out_stride;
        // Reserved bytes 60 to 63 and 88 to 127 carry junk, which must be ignored
        v[`LG_JD_OUT_STRIDE+32+:32] = 32'hA5A5_0000 | 32'(d.tag[15:0]);
        v[`LG_JD_ERR_BASE+:64]      = d.err_base;
        v[`LG_JD_STATE_BASE+:64]    = d.state_base;
        v[`LG_JD_LR+:32]            = d.lr;
        v[`LG_JD_EPS+:32]           = d.eps;
        v[1023:704]                 = {10{32'h5A5A_C3C3}};
        return v;
    endfunction

    function automatic desc_t gather_desc(int unsigned tbl, int unsigned bags);
        desc_t d;
        d.op = 0;
        d.tbl = tbl;
        d.flags = $urandom_range(1, 0) << 1 | $urandom_range(1, 0) << 2 |
            $urandom_range(1, 0) << 3 | $urandom_range(1, 0) << 4;
        d.pool = $urandom_range(3, 0);
        d.oob = $urandom_range(2, 0);
        d.opt = 0;
        d.tag = 0;
        d.pad = {$urandom, $urandom};
        d.bags = bags;
        d.num_idx = $urandom;
        d.idx_base = {$urandom, $urandom} & ~64'h3F;
        d.off_base = {$urandom, $urandom} & ~64'h3F;
        d.wgt_base = {$urandom, $urandom} & ~64'h3;
        d.out_base = {$urandom, $urandom} & ~64'h3;
        d.out_stride = $urandom & ~32'h3;
        d.err_base = {$urandom, $urandom} & ~64'hF;
        d.state_base = {$urandom, $urandom} & ~64'h3;
        d.lr = $urandom;
        d.eps = $urandom;
        return d;
    endfunction

    // ------------------------------------------------------------------
    // Table store as lg_regs keeps it

    bit                  live           [NT];
    bit                  defined        [NT] [2];
    logic [`LG_TD_W-1:0] tdesc          [NT] [2];
    int                  refcnt         [NT] [2];
    int                  last_adm_table;
    logic                last_adm_slot;
    logic [`LG_TD_W-1:0] last_adm_desc;
    int                  adm_count;

    assign adm_slot    = live[adm_table];
    assign adm_defined = defined[adm_table][live[adm_table]];

    function automatic logic [`LG_TD_W-1:0] make_table(logic [`LG_FMT_W-1:0] fmt, int gen);
        logic [`LG_TD_W-1:0] t;
        t                          = '0;
        t[`LG_TD_BASE+:64]         = {$urandom, $urandom} & ~64'h3;
        t[`LG_TD_ROWS+:`LG_ROWS_W] = 33'($urandom_range(100000, 1));
        t[`LG_TD_DIM+:`LG_DIM_W]   = 11'(4 * $urandom_range(256, 1));
        t[`LG_TD_FMT+:`LG_FMT_W]   = fmt;
        t[`LG_TD_STRIDE+:32]       = $urandom & ~32'h3;
        t[`LG_TD_CACHE]            = 1'($urandom_range(1, 0));
        t[`LG_TD_GEN+:`LG_GEN_W]   = 16'(gen);
        return t;
    endfunction

    task automatic define_table(int t, int slot, logic [`LG_FMT_W-1:0] fmt, int gen);
        tdesc[t][slot]   = make_table(fmt, gen);
        defined[t][slot] = 1'b1;
    endtask

    always @(posedge clk) begin
        if (rst_n && adm_valid) begin
            adm_count++;
            last_adm_table = int'(adm_table);
            last_adm_slot  = adm_slot;
            last_adm_desc  = tdesc[adm_table][adm_slot];
            if (adm_defined) begin
                refcnt[adm_table][adm_slot]++;
            end
        end
        adm_desc <= tdesc[adm_table][adm_slot];
        if (rst_n && rel_valid) begin
            if (refcnt[rel_table][rel_slot] == 0) begin
                fail($sformatf(
                     "release of table %0d slot %0d with a zero count", rel_table, rel_slot));
            end else begin
                refcnt[rel_table][rel_slot]--;
            end
        end
    end

    // ------------------------------------------------------------------
    // Expected reject cause, from the descriptor rules

    function automatic int expected_cause(desc_t d);
        longint unsigned size;
        size = d.flags[1] ? 8 : 4;
        if (d.op > 1 || d.tbl > 63 || d.oob == 3) return int'(`LG_RJ_FIELD);
        if ((d.idx_base % size) != 0 || (d.off_base % size) != 0 || (d.wgt_base % 4) != 0
            || (d.out_base % 4) != 0 || (d.state_base % 4) != 0 || (d.out_stride % 4) != 0
            || (d.err_base % 16) != 0)
            return int'(`LG_RJ_ALIGN);
        if (d.op == 1 && !upd_present) return int'(`LG_RJ_NO_UPDATE);
        if (!defined[d.tbl][live[d.tbl]]) return int'(`LG_RJ_TABLE);
        if (d.op == 1 && tdesc[d.tbl][live[d.tbl]][`LG_TD_FMT+:3] >= 3) return int'(`LG_RJ_FORMAT);
        return int'(`LG_RJ_NONE);
    endfunction

    // Submit one descriptor; waits at a negative edge for a free ring entry
    task automatic submit(int q, desc_t d, output int unsigned tag);
        logic            [1023:0] v;
        longint unsigned          address;
        int                       size;
        int                       entry;
        tjob_t                    t;
        size = 1 << sq_log2[q];
        while (((sq_tail[q] - sq_head_of(q)) & 32'hFFFF) >= size) @(negedge clk);
        tag     = next_tag++;
        d.tag   = tag;
        v       = pack_desc(d);
        entry   = sq_tail[q] % size;
        address = sq_base[q] + 128 * longint'(entry);
        for (int b = 0; b < 128; b++) begin
            mem[address+longint'(b)] = v[b*8+:8];
        end
        t       = '{default: 0};
        t.d     = d;
        t.queue = q;
        t.seq   = submitted[q].size();
        t.cause = expected_cause(d);
        t.job   = -1;
        tj[tag] = t;
        submitted[q].push_back(tag);
        sq_tail[q] = (sq_tail[q] + 1) & 32'hFFFF;
    endtask

    // ------------------------------------------------------------------
    // Stream-read memory

    typedef struct {
        longint unsigned addr;
        int beats;
        int tag;
        longint unsigned due;
    } sreq_t;

    sreq_t sreqs       [$];
    sreq_t sr_cur;
    int    sr_beat;
    bit    sr_busy;
    int    sq_requests;

    always @(posedge clk) begin
        if (!rst_n) begin
            sq_req_ready <= 1'b0;
            sr_valid     <= 1'b0;
            sr_busy = 0;
            sreqs.delete();
        end else begin
            sq_req_ready <= ($urandom_range(99, 0) < p_sq_ready);
            if (sq_req_valid && sq_req_ready) begin
                sreq_t           r;
                int              q;
                longint unsigned expect_addr;
                int              entry;
                q = int'(sq_req_tag[3:0]);
                if (sq_req_queue != 4'(q))
                    fail($sformatf("descriptor read of queue %0d names queue %0d", q, sq_req_queue
                         ));
                entry       = sq_head_of(q) % (1 << sq_log2[q]);
                expect_addr = sq_base[q] + 128 * longint'(entry);
                sq_requests++;
                if (sq_req_addr != expect_addr) begin
                    fail($sformatf(
                         "descriptor read of queue %0d at %h, expected %h",
                         q,
                         sq_req_addr,
                         expect_addr
                         ));
                end
                if (sq_req_beats != 2) fail("descriptor read is not two beats");
                if (sq_req_tag[7:4] != 0) fail("descriptor read tag has high bits");
                if (!(trk_init_done && fetch_init_done)) fail("descriptor read before init done");
                if (aborting[q] || state_of(q) == `LG_QS_ABORTED) begin
                    fail($sformatf("descriptor read of queue %0d taken after its abort request", q
                         ));
                end
                r.addr  = sq_req_addr;
                r.beats = int'(sq_req_beats);
                r.tag   = int'(sq_req_tag);
                r.due   = cycle + longint'($urandom_range(sr_lat_max, 2));
                sreqs.push_back(r);
            end

            sr_valid <= 1'b0;
            if (!sr_busy && sreqs.size() > 0) begin
                int pick;
                pick = $urandom_range(sreqs.size() - 1, 0);
                if (sreqs[pick].due <= cycle) begin
                    sr_cur = sreqs[pick];
                    sreqs.delete(pick);
                    sr_busy = 1;
                    sr_beat = 0;
                end
            end
            if (sr_busy && $urandom_range(3, 0) != 0) begin
                longint unsigned         a;
                logic            [511:0] data;
                a = sr_cur.addr + longint'(64 * sr_beat);
                for (int b = 0; b < 64; b++) data[b*8+:8] = mem_rd(a + longint'(b));
                sr_valid  <= 1'b1;
                sr_client <= `LG_SR_QUEUE;
                sr_tag    <= 8'(sr_cur.tag);
                sr_data   <= data;
                sr_resp   <= rd_err_beat.exists(a) ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
                sr_last   <= (sr_beat == sr_cur.beats - 1);
                sr_beat++;
                if (sr_beat == sr_cur.beats) sr_busy = 0;
            end else if ($urandom_range(9, 0) == 0) begin
                // Another client's beat with a tag that names a queue
                sr_valid  <= 1'b1;
                sr_client <= `LG_SR_INDEX;
                sr_tag    <= 8'($urandom_range(15, 0));
                sr_data   <= {16{$urandom}};
                sr_resp   <= `LG_AXI_RESP_SLVERR;
                sr_last   <= 1'($urandom_range(1, 0));
            end
        end
    end

    // ------------------------------------------------------------------
    // Job admission monitor

    logic            [  NJ-1:0] valid_prev;
    int                         job_tag    [NJ];
    int                         next_bag   [NJ];
    longint unsigned            admit_cycle[NJ];

    // Records as the units store them from the context write
    logic            [JI_W-1:0] ctx_info   [NJ];
    logic            [JI_W-1:0] unit_info;

    always @(posedge clk) begin
        if (jctx_valid) ctx_info[jctx_job] <= jctx_info;
    end

    function automatic logic [JI_W-1:0] info_of(int j);
        return ctx_info[j];
    endfunction

    // A unit's context, read where lg_index takes a bag
    lg_job_ctx #(
        .WIDTH(JI_W),
        .READS(1)
    ) u_unit_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (jctx_info),
        .rd_valid (bag_valid && bag_ready),
        .rd_job   (bag_job),
        .rd_data  (unit_info)
    );

    task automatic check_admission(int j, logic [JI_W-1:0] ji);
        int unsigned tag;
        desc_t       d;
        int          q;
        tag = ji[`LG_JI_TAG+:32];
        q   = j / 2;
        if (!tj.exists(tag)) begin
            fail($sformatf("job slot %0d admitted unknown tag %0d", j, tag));
            return;
        end
        d = tj[tag].d;
        if (tj[tag].queue != q)
            fail($sformatf("tag %0d of queue %0d admitted into slot %0d", tag, tj[tag].queue, j));
        if (tj[tag].admitted) fail($sformatf("tag %0d admitted twice", tag));
        if (tj[tag].cause != 0)
            fail($sformatf("tag %0d admitted, expected reject cause %0d", tag, tj[tag].cause));
        if (tj[tag].seq <= last_admit_seq[q])
            fail($sformatf("tag %0d admitted out of ring order", tag));
        last_admit_seq[q] = tj[tag].seq;
        if (ji[`LG_JI_VALID] != 1'b1) fail("jctx_info valid bit");
        if (ji[`LG_JI_OP] != d.op[0]) fail("jctx_info op");
        if (ji[`LG_JI_TABLE+:6] != d.tbl[5:0]) fail("jctx_info table");
        if (ji[`LG_JI_IDX64] != d.flags[1]) fail("jctx_info idx64");
        if (ji[`LG_JI_RELAXED] != d.flags[2]) fail("jctx_info relaxed");
        if (ji[`LG_JI_OUT_BF16] != d.flags[3]) fail("jctx_info out_bf16");
        if (ji[`LG_JI_OUT_STREAM] != d.flags[4]) fail("jctx_info out_stream");
        if (ji[`LG_JI_POOL+:2] != d.pool[1:0]) fail("jctx_info pool");
        if (ji[`LG_JI_OOB+:2] != d.oob[1:0]) fail("jctx_info oob");
        if (ji[`LG_JI_OPT] != d.opt[0]) fail("jctx_info opt");
        if (ji[`LG_JI_PAD+:64] != d.pad) fail("jctx_info pad");
        if (ji[`LG_JI_BAGS+:32] != d.bags) fail("jctx_info bags");
        if (ji[`LG_JI_NUM_IDX+:32] != d.num_idx) fail("jctx_info num_idx");
        if (ji[`LG_JI_IDX_BASE+:64] != d.idx_base) fail("jctx_info idx_base");
        if (ji[`LG_JI_OFF_BASE+:64] != d.off_base) fail("jctx_info off_base");
        if (ji[`LG_JI_WGT_BASE+:64] != d.wgt_base) fail("jctx_info wgt_base");
        if (ji[`LG_JI_OUT_BASE+:64] != d.out_base) fail("jctx_info out_base");
        if (ji[`LG_JI_OUT_STRIDE+:32] != d.out_stride) fail("jctx_info out_stride");
        if (ji[`LG_JI_ERR_BASE+:64] != d.err_base) fail("jctx_info err_base");
        if (ji[`LG_JI_STATE_BASE+:64] != d.state_base) fail("jctx_info state_base");
        if (ji[`LG_JI_LR+:32] != d.lr) fail("jctx_info lr");
        if (ji[`LG_JI_EPS+:32] != d.eps) fail("jctx_info eps");
        if (last_adm_table != int'(d.tbl)) fail("admission asked for another table");
        if (ji[`LG_JI_GEN_SLOT] != last_adm_slot) fail("jctx_info generation slot");
        if (ji[`LG_JI_GEN+:16] != last_adm_desc[`LG_TD_GEN+:16]) fail("jctx_info generation");
        if (ji[`LG_JI_TBL_BASE+:64] != last_adm_desc[`LG_TD_BASE+:64]) fail("jctx_info table base");
        if (ji[`LG_JI_TBL_ROWS+:33] != last_adm_desc[`LG_TD_ROWS+:33]) fail("jctx_info table rows");
        if (ji[`LG_JI_TBL_DIM+:11] != last_adm_desc[`LG_TD_DIM+:11]) fail("jctx_info table dim");
        if (ji[`LG_JI_TBL_FMT+:3] != last_adm_desc[`LG_TD_FMT+:3]) fail("jctx_info table format");
        if (ji[`LG_JI_TBL_STRIDE+:32] != last_adm_desc[`LG_TD_STRIDE+:32])
            fail("jctx_info table stride");
        if (ji[`LG_JI_TBL_CACHE] != last_adm_desc[`LG_TD_CACHE]) fail("jctx_info table cache");

        // FENCE: every earlier job of the queue has its record written
        if (d.flags[0]) begin
            for (int s = 0; s < tj[tag].seq; s++) begin
                if (!tj[submitted[q][s]].cmp_done_seen) begin
                    fail($sformatf(
                         "FENCE tag %0d admitted before tag %0d completed", tag, submitted[q][s]));
                end
            end
        end
        if (!(trk_init_done && fetch_init_done)) fail("admission before init done");

        // The generation a record must name is the live one of our own table
        // store when the job asked for its table
        tj[tag].admitted = 1;
        tj[tag].job      = j;
        tj[tag].gen      = int'(last_adm_desc[`LG_TD_GEN+:16]);
        tj[tag].slot     = int'(last_adm_slot);
        job_tag[j]       = int'(tag);
        next_bag[j]      = 0;
        admit_cycle[j]   = cycle;
    endtask

    // Context write: one per admission, into a free slot whose valid bit
    // rises on the same edge
    logic                 jctx_prev;
    logic [`LG_JOB_W-1:0] jctx_job_prev;
    int                   jctx_writes;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_prev <= '0;
            jctx_prev  <= 1'b0;
        end else begin
            if (jctx_valid) begin
                if (job_valid[jctx_job])
                    fail($sformatf("context write into valid job slot %0d", jctx_job));
                check_admission(int'(jctx_job), jctx_info);
                jctx_writes++;
            end
            if (job_valid != q_job_busy) fail("job_valid differs from q_job_busy");
            for (int j = 0; j < NJ; j++) begin
                if (job_valid[j] && !valid_prev[j] && !(jctx_prev && int'(jctx_job_prev) == j)) begin
                    fail($sformatf("job slot %0d turned valid without a context write", j));
                end
            end
            if (jctx_prev && !job_valid[jctx_job_prev])
                fail("job slot not valid on the edge of its context write");
            valid_prev    <= job_valid;
            jctx_prev     <= jctx_valid;
            jctx_job_prev <= jctx_job;
        end
    end

    // ------------------------------------------------------------------
    // lg_index, lg_output, lg_update and lg_reconf abort models. One block,
    // so that the abort request sees the bag and update ends the unit has
    // taken before it, and counts only those.

    typedef struct {
        int job;
        int bag;
        int unsigned tag;
        longint unsigned due;
    } bag_t;

    typedef struct {
        int job;
        int unsigned tag;
        longint unsigned due;
    } ujob_t;

    bag_t            staged         [ $];
    bag_t            framed         [ $];
    ujob_t           ujobs          [ $];
    int              grants         [NQ];
    int              grant_log      [ $];
    bit              aborting       [NQ];
    int unsigned     done_tag;
    int unsigned     udone_tag;
    longint unsigned abort_min_cycle[NQ];
    int              abort_overlap;
    int              update_cancels;
    int              aborts_done;
    int              unstages;
    int              abort_pulses;

    function automatic int framed_of(int q);
        int n;
        n = 0;
        foreach (framed[i]) if (framed[i].job / 2 == q) n++;
        return n;
    endfunction

    function automatic int staged_of(int q);
        int n;
        n = 0;
        foreach (staged[i]) if (staged[i].job / 2 == q) n++;
        return n;
    endfunction

    // Like lg_reconf, every queue's abort runs on its own, and a request may
    // come while aborts of other queues are still running
    task automatic take_abort(int q);
        if (aborting[q])
            fail($sformatf("second abort request for queue %0d while its abort runs", q));
        if (state_of(q) != `LG_QS_ABORTING) fail("abort request for a queue not ABORTING");
        foreach (aborting[k]) if (aborting[k]) abort_overlap++;
        abort_min_cycle[q] = cycle + 20;
        aborting[q]        = 1;
        // Jobs still open at the request end ABORTED
        for (int k = 0; k < 2; k++) begin
            int j;
            j = 2 * q + k;
            if (job_valid[j]) begin
                int unsigned tag;
                tag = job_tag[j];
                if (info_of(j) [`LG_JI_OP] == `LG_OP_GATHER) begin
                    if (tj[tag].done < int'(tj[tag].d.bags)) tj[tag].aborted = 1;
                end else if (!tj[tag].udone) begin
                    tj[tag].aborted = 1;
                end
            end
        end
        for (int i = staged.size() - 1; i >= 0; i--) begin
            if (staged[i].job / 2 == q) staged.delete(i);
        end
        for (int i = ujobs.size() - 1; i >= 0; i--) begin
            if (ujobs[i].job / 2 == q) ujobs.delete(i);
        end
    endtask

    // Give-back of a paused queue's staged bags: they are granted again
    // later, from the lowest bag given back in each job
    task automatic take_unstage(int q);
        if (state_of(q) != `LG_QS_PAUSED) fail("staged bags given back by a queue not PAUSED");
        if (bag_valid && int'(bag_job) / 2 == q)
            fail("staged bags given back with a bag of the queue on offer");
        for (int i = staged.size() - 1; i >= 0; i--) begin
            if (staged[i].job / 2 == q) begin
                if (staged[i].bag < next_bag[staged[i].job])
                    next_bag[staged[i].job] = staged[i].bag;
                grants[q]--;
                staged.delete(i);
            end
        end
        unstages++;
    endtask

    task automatic take_grant();
        int          j;
        int unsigned tag;
        bag_t        b;
        j   = int'(bag_job);
        tag = info_of(j) [`LG_JI_TAG+:32];
        if (!job_valid[j]) fail($sformatf("bag grant for empty job slot %0d", j));
        if (unit_info != info_of(j))
            fail($sformatf("unit context of job slot %0d differs from its write", j));
        else if (info_of(j) [`LG_JI_OP] != `LG_OP_GATHER) fail("bag grant for an UPDATE job");
        if (int'(bag_num) != next_bag[j]) begin
            fail($sformatf("job slot %0d granted bag %0d, expected %0d", j, bag_num, next_bag[j]));
        end
        if (bag_num >= info_of(j) [`LG_JI_BAGS+:32]) fail("bag grant past the job's bag count");
        if (aborting[j/2]) fail("bag grant after the queue's abort request");
        if (staged_of(j / 2) >= 8)
            fail($sformatf("bag grant to queue %0d with eight bags staged", j / 2));
        // The older job of the queue goes first
        begin
            int other;
            other = j ^ 1;
            if (job_valid[other] && admit_cycle[other] < admit_cycle[j] && info_of(
                    other
                ) [`LG_JI_OP] ==
                `LG_OP_GATHER
                && next_bag[other] < int'(info_of(
                    other
                ) [`LG_JI_BAGS+:32]) && !tj[job_tag[other]].aborted) begin
                fail($sformatf("job slot %0d granted ahead of the older slot %0d", j, other));
            end
        end
        next_bag[j]++;
        grants[j/2]++;
        grant_log.push_back(j / 2);
        b.job = j;
        b.bag = int'(bag_num);
        b.tag = tag;
        b.due = 0;
        staged.push_back(b);
    endtask

    always @(posedge clk) begin
        if (!rst_n) begin
            bag_ready        <= 1'b0;
            frm_valid        <= 1'b0;
            bag_done_valid   <= 1'b0;
            ujob_ready       <= 1'b0;
            ujob_done_valid  <= 1'b0;
            abort_done_valid <= 1'b0;
            foreach (aborting[k]) aborting[k] = 0;
            staged.delete();
            framed.delete();
            ujobs.delete();
        end else begin
            // Abort request and give-back, ahead of the ends taken in this cycle
            if (abort_req_valid) take_abort(int'(abort_req_queue));
            if (unstage_valid) take_unstage(int'(unstage_queue));

            // Ends taken by the unit in this cycle
            if (bag_done_valid) begin
                tj[done_tag].done++;
                if (bag_done_err) tj[done_tag].errs++;
            end
            if (ujob_done_valid) begin
                tj[udone_tag].udone   = 1;
                tj[udone_tag].ustatus = int'(ujob_done_status);
                tj[udone_tag].ucount  = int'(ujob_done_count);
                tj[udone_tag].uerrs   = int'(ujob_done_errors);
            end

            // Bag grants
            bag_ready <= ($urandom_range(99, 0) < p_bag_ready);
            if (bag_valid && bag_ready) take_grant();

            // Framing, one bag per cycle into a free lane
            frm_valid <= 1'b0;
            if (!hold_index) begin
                for (int i = 0; i < staged.size(); i++) begin
                    if (q_frame_en[staged[i].job/2] && framed.size() < lanes) begin
                        bag_t b;
                        b     = staged[i];
                        b.due = cycle + longint'($urandom_range(bag_lat_max, 1));
                        staged.delete(i);
                        framed.push_back(b);
                        frm_valid <= 1'b1;
                        frm_job   <= 5'(b.job);
                        break;
                    end
                end
            end

            // Bag ends; an aborting queue's bags end with abort records
            bag_done_valid <= 1'b0;
            for (int i = 0; i < framed.size(); i++) begin
                if (framed[i].due <= cycle || aborting[framed[i].job/2]) begin
                    bag_done_valid <= 1'b1;
                    bag_done_job <= 5'(framed[i].job);
                    bag_done_err <= aborting[framed[i].job/2] || ($urandom_range(
                        99, 0
                    ) < p_bag_err);
                    done_tag = framed[i].tag;
                    framed.delete(i);
                    break;
                end
            end

            // Update jobs
            ujob_ready <= ($urandom_range(99, 0) < p_ujob_ready);
            if (ujob_valid && ujob_ready) begin
                ujob_t u;
                int    j;
                j = int'(ujob_job);
                if (!job_valid[j] || info_of(j) [`LG_JI_OP] != `LG_OP_UPDATE) begin
                    fail($sformatf("update hand-off of job slot %0d that is not an UPDATE job", j));
                end
                u.job = j;
                u.tag = info_of(j) [`LG_JI_TAG+:32];
                u.due = cycle + longint'($urandom_range(40, 2));
                // lg_update takes a job of an aborting queue and cancels it
                if (aborting[j/2]) update_cancels++;
                else ujobs.push_back(u);
            end
            ujob_done_valid <= 1'b0;
            for (int i = 0; i < ujobs.size(); i++) begin
                if (ujobs[i].due <= cycle) begin
                    ujob_done_valid <= 1'b1;
                    ujob_done_job <= 5'(ujobs[i].job);
                    ujob_done_status <= ($urandom_range(
                        99, 0
                    ) < p_ustatus_err) ? `LG_CS_ERRORS : `LG_CS_OK;
                    ujob_done_count <= `LG_UPD_COUNT_W'($urandom_range(1000, 0));
                    ujob_done_errors <= `LG_UPD_COUNT_W'($urandom_range(20, 0));
                    udone_tag = ujobs[i].tag;
                    ujobs.delete(i);
                    break;
                end
            end

            // A queue's abort is done once its framed bags have ended and no
            // update job of it is on offer, one queue per cycle, lowest first
            abort_done_valid <= 1'b0;
            for (int q = 0; q < NQ; q++) begin
                if (aborting[q] && !(abort_req_valid && int'(abort_req_queue) == q)
                    && cycle >= abort_min_cycle[q] && framed_of(
                        q
                    ) == 0 && !queue_q_busy[q] &&
                        !(bag_done_valid && int'(bag_done_job) / 2 == q)) begin
                    abort_done_valid <= 1'b1;
                    abort_done_queue <= 4'(q);
                    aborting[q] = 0;
                    aborts_done++;
                    break;
                end
            end
        end
    end

    // ------------------------------------------------------------------
    // Completion record writes as lg_output does them

    typedef struct {
        int queue;
        int resp;
        int unsigned tag;
        longint unsigned due;
    } cdone_t;

    cdone_t      cdones     [ $];
    int unsigned record_tags[ $];
    int          comp_pulses[NQ];
    int          err_pulses;

    task automatic check_record(int q, longint unsigned address, logic [255:0] r);
        int unsigned           tag;
        tjob_t                 t;
        int                    size;
        int                    entry;
        longint unsigned       expect_addr;
        logic            [7:0] exp_status;
        int                    exp_bags;
        int                    exp_errs;
        tag         = r[`LG_CR_TAG+:32];
        size        = 1 << cq_log2[q];
        entry       = issue_model[q] % size;
        expect_addr = cq_base[q] + 32 * longint'(entry);
        if (address != expect_addr)
            fail($sformatf("record of queue %0d at %h, expected %h", q, address, expect_addr));
        if (((issue_model[q] - cq_head[q]) & 32'hFFFF) >= size)
            fail($sformatf("record of queue %0d overruns the ring", q));
        issue_model[q] = (issue_model[q] + 1) & 32'hFFFF;
        if (!tj.exists(tag)) begin
            fail($sformatf("record with unknown tag %0d", tag));
            return;
        end
        t = tj[tag];
        if (t.rec_seen) fail($sformatf("second record for tag %0d", tag));
        tj[tag].rec_seen   = 1;
        tj[tag].rec_status = int'(r[`LG_CR_STATUS+:8]);
        tj[tag].rec_gen    = int'(r[`LG_CR_GEN+:16]);
        if (t.queue != q) fail($sformatf("record of tag %0d on queue %0d", tag, q));
        if (r[`LG_CR_QUEUE+:8] != 8'(q)) fail("record queue field");
        if (r[`LG_CR_TABLE+:8] != 8'(t.d.tbl)) fail("record table field");
        if (r[95:81] != 0 || r[255:160] != 0) fail("record reserved bytes not zero");
        if (t.cause != 0) begin
            exp_status = `LG_CS_REJECTED;
            exp_bags   = 0;
            exp_errs   = 0;
            if (t.admitted) fail($sformatf("tag %0d rejected after admission", tag));
            if (r[`LG_CR_REJECT+:8] != 8'(t.cause)) begin
                fail($sformatf(
                     "tag %0d reject cause %0d, expected %0d", tag, r[`LG_CR_REJECT+:8], t.cause));
            end
            if (r[`LG_CR_GEN+:16] != 0 || r[`LG_CR_GEN_SLOT] != 0)
                fail("rejected record names a generation");
        end else begin
            if (!t.admitted) fail($sformatf("record for tag %0d that was never admitted", tag));
            if (r[`LG_CR_REJECT+:8] != 0) fail("reject cause on an admitted job");
            if (r[`LG_CR_GEN+:16] != 16'(t.gen)) fail("record generation");
            if (r[`LG_CR_GEN_SLOT] != 1'(t.slot)) fail("record generation slot");
            if (t.aborted) begin
                // An aborted UPDATE keeps the counts its update reported
                // before the abort finished, or zero when none came
                exp_status = `LG_CS_ABORTED;
                exp_bags = (t.d.op == 0) ? t.done : (t.udone && (r[`LG_CR_BAGS+:32] != 0)) ? t.ucount : 0;
                exp_errs = (t.d.op == 0) ? t.errs : (t.udone && (r[`LG_CR_BAGS+:32] != 0)) ? t.uerrs : 0;
            end else if (t.d.op == 1) begin
                exp_status = 8'(t.ustatus);
                exp_bags   = t.ucount;
                exp_errs   = t.uerrs;
                if (!t.udone) fail($sformatf("UPDATE tag %0d completed before its update", tag));
            end else begin
                exp_status = (t.errs != 0) ? `LG_CS_ERRORS : `LG_CS_OK;
                exp_bags   = int'(t.d.bags);
                exp_errs   = t.errs;
                if (t.done != int'(t.d.bags))
                    fail($sformatf(
                         "tag %0d completed with %0d of %0d bags done", tag, t.done, t.d.bags));
            end
        end
        if (r[`LG_CR_STATUS+:8] != exp_status) begin
            fail($sformatf("tag %0d status %0d, expected %0d", tag, r[`LG_CR_STATUS+:8], exp_status
                 ));
        end
        if (r[`LG_CR_BAGS+:32] != 32'(exp_bags))
            fail($sformatf("tag %0d bags %0d, expected %0d", tag, r[`LG_CR_BAGS+:32], exp_bags));
        if (r[`LG_CR_ERR_BAGS+:32] != 32'(exp_errs))
            fail($sformatf(
                 "tag %0d errored bags %0d, expected %0d", tag, r[`LG_CR_ERR_BAGS+:32], exp_errs));
    endtask

    always @(posedge clk) begin
        if (!rst_n) begin
            cmp_ready      <= 1'b0;
            cmp_done_valid <= 1'b0;
            cdones.delete();
        end else begin
            cmp_ready <= ($urandom_range(99, 0) < p_cmp_ready);
            if (cmp_valid && cmp_ready) begin
                cdone_t c;
                int     q;
                q = int'(cmp_queue);
                check_record(q, cmp_addr, cmp_data);
                record_tags.push_back(cmp_data[`LG_CR_TAG+:32]);
                for (int b = 0; b < 32; b++) mem[cmp_addr+longint'(b)] = cmp_data[b*8+:8];
                c.queue = q;
                c.resp  = wr_err_addr.exists(cmp_addr) ? 2 : 0;
                c.tag   = cmp_data[31:0];
                c.due   = cycle + longint'($urandom_range(cmp_lat_max, 1));
                if (cdones.size() > 0 && c.due < cdones[$].due) c.due = cdones[$].due;
                cdones.push_back(c);
                rec_count[q]++;
            end
            cmp_done_valid <= 1'b0;
            if (!cmp_hold && cdones.size() > 0 && cdones[0].due <= cycle) begin
                cmp_done_valid <= 1'b1;
                cmp_done_queue <= 4'(cdones[0].queue);
                cmp_done_resp  <= 2'(cdones[0].resp);
                if (tj.exists(cdones[0].tag)) tj[cdones[0].tag].cmp_done_seen = 1;
                void'(cdones.pop_front());
            end
        end
    end

    // Pulses and ring tails
    int tail_model[NQ];

    always @(posedge clk) begin
        if (rst_n) begin
            if (q_err_pulse) err_pulses++;
            if (q_abort_pulse) abort_pulses++;
            for (int q = 0; q < NQ; q++) begin
                if (q_comp_pulse[q]) comp_pulses[q]++;
                if (cq_tail_of(q) != tail_model[q]) begin
                    fail(
                        $sformatf(
                        "CQ_TAIL of queue %0d is %0d, expected %0d", q, cq_tail_of(q), tail_model[q]
                        ));
                end
            end
            // The tail moves one cycle after the write response
            if (cmp_done_valid)
                tail_model[cmp_done_queue] = (tail_model[cmp_done_queue] + 1) & 32'hFFFF;
        end
    end

    // Host consumer
    always @(posedge clk) begin
        if (rst_n) begin
            for (int q = 0; q < NQ; q++) begin
                if (auto_consume[q] && cq_head[q] != cq_tail_of(
                        q
                    ) && $urandom_range(
                        3, 0
                    ) == 0) begin
                    cq_head[q] <= (cq_head[q] + 1) & 32'hFFFF;
                end
            end
        end
    end

    // Outputs in reset
    logic rst_prev;

    initial rst_prev = 1'b1;

    always @(posedge clk) begin
        rst_prev <= rst_n;
        if (!rst_n && !rst_prev) begin
            if (sq_req_valid || adm_valid || rel_valid || abort_req_valid || bag_valid || cmp_valid || ujob_valid) begin
                fail("a valid output is high in reset");
            end
        end
    end

    // ------------------------------------------------------------------
    // Sequences

    task automatic tick(int n = 1);
        repeat (n) @(negedge clk);
    endtask

    task automatic command(int q, logic [`LG_QC_W-1:0] op);
        q_cmd_valid = 1'b1;
        q_cmd_queue = 4'(q);
        q_cmd_op    = 3'(op);
        tick();
        q_cmd_valid = 1'b0;
    endtask

    task automatic setup_queue(int q, int sq_l2, int cq_l2, int w);
        sq_base[q]    = 64'h0000_0010_0000_0000 + longint'(q) * 64'h0100_0000;
        cq_base[q]    = 64'h0000_0020_0000_0000 + longint'(q) * 64'h0100_0000 + 64'h20;
        sq_log2[q]    = sq_l2;
        cq_log2[q]    = cq_l2;
        weight[q]     = w;
        q_sq_reset[q] = 1'b1;
        q_cq_reset[q] = 1'b1;
        tick();
        q_sq_reset[q]  = 1'b0;
        q_cq_reset[q]  = 1'b0;
        sq_tail[q]     = 0;
        cq_head[q]     = 0;
        issue_model[q] = 0;
        tail_model[q]  = 0;
    endtask

    task automatic defaults();
        p_sq_ready    = 70;
        p_bag_ready   = 70;
        p_cmp_ready   = 70;
        p_ujob_ready  = 70;
        p_bag_err     = 0;
        p_ustatus_err = 0;
        sr_lat_max    = 20;
        bag_lat_max   = 30;
        cmp_lat_max   = 20;
        cmp_hold      = 0;
        lanes         = 8;
        hold_index    = 0;
    endtask

    task automatic reset_all(bit upd = 1, bit init = 1);
        rst_n           = 1'b0;
        q_cmd_valid     = 1'b0;
        q_sq_reset      = '0;
        q_cq_reset      = '0;
        trk_init_done   = init;
        fetch_init_done = 1'b1;
        upd_present     = upd;
        for (int q = 0; q < NQ; q++) begin
            sq_base[q]        = 0;
            sq_log2[q]        = 4;
            sq_tail[q]        = 0;
            cq_base[q]        = 0;
            cq_log2[q]        = 4;
            cq_head[q]        = 0;
            weight[q]         = 1;
            auto_consume[q]   = 1;
            grants[q]         = 0;
            rec_count[q]      = 0;
            issue_model[q]    = 0;
            tail_model[q]     = 0;
            comp_pulses[q]    = 0;
            aborting[q]       = 0;
            last_admit_seq[q] = -1;
            submitted[q].delete();
        end
        for (int t = 0; t < NT; t++) begin
            live[t]       = 0;
            defined[t][0] = 0;
            defined[t][1] = 0;
            refcnt[t][0]  = 0;
            refcnt[t][1]  = 0;
            tdesc[t][0]   = '0;
            tdesc[t][1]   = '0;
        end
        tj.delete();
        record_tags.delete();
        mem.delete();
        rd_err_beat.delete();
        wr_err_addr.delete();
        grant_log.delete();
        err_pulses     = 0;
        adm_count      = 0;
        sq_requests    = 0;
        aborts_done    = 0;
        abort_overlap  = 0;
        update_cancels = 0;
        unstages       = 0;
        abort_pulses   = 0;
        defaults();
        tick(4);
        rst_n = 1'b1;
        tick();
    endtask

    task automatic begin_test(string name, bit upd = 1);
        test_name   = name;
        test_errors = 0;
        reset_all(upd);
    endtask

    task automatic end_test();
        if (test_errors == 0) begin
            passed++;
            $display("PASS %s", test_name);
        end else begin
            failed++;
            $display("FAIL %s (%0d errors)", test_name, test_errors);
        end
    endtask

    // Wait until every submitted job of the listed queues has its record acknowledged
    task automatic wait_records(int limit);
        int waited;
        bit pending;
        waited = 0;
        do begin
            pending = 0;
            foreach (tj[tag]) if (!tj[tag].cmp_done_seen) pending = 1;
            if (pending) tick();
            waited++;
        end while (pending && waited < limit);
        if (pending) begin
            foreach (tj[tag]) begin
                if (!tj[tag].cmp_done_seen) begin
                    fail($sformatf(
                         "tag %0d of queue %0d has no record (state %0d)",
                         tag,
                         tj[tag].queue,
                         state_of(
                             tj[tag].queue
                         )
                         ));
                    break;
                end
            end
        end
        tick(4);
    endtask

    // Common closing checks
    task automatic final_checks();
        for (int q = 0; q < NQ; q++) begin
            if (sq_head_of(q) != sq_tail[q])
                fail($sformatf("SQ_HEAD of queue %0d is %0d, tail %0d", q, sq_head_of(q), sq_tail[q]
                     ));
            if (cq_tail_of(q) != (rec_count[q] & 32'hFFFF))
                fail($sformatf(
                     "CQ_TAIL of queue %0d is %0d after %0d records", q, cq_tail_of(q), rec_count[q]
                     ));
            if (!q_quiet[q]) fail($sformatf("queue %0d not quiet at the end", q));
        end
        for (int t = 0; t < NT; t++) begin
            if (refcnt[t][0] != 0 || refcnt[t][1] != 0)
                fail($sformatf("table %0d counts %0d/%0d at the end", t, refcnt[t][0], refcnt[t][1]
                     ));
        end
        if (q_job_busy != 0) fail("job slots still busy at the end");
        if (cmp_valid || bag_valid || ujob_valid) fail("an offer is still pending at the end");
    endtask

    // ------------------------------------------------------------------
    // Tests

    task automatic test_basic();
        int unsigned unused_tag;
        begin_test("basic");
        define_table(3, 0, `LG_FMT_FP32, 7);
        setup_queue(0, 4, 4, 1);
        command(0, `LG_QC_RESUME);
        for (int i = 0; i < 12; i++) submit(0, gather_desc(3, $urandom_range(6, 1)), unused_tag);
        submit(0, gather_desc(3, 0), unused_tag);
        wait_records(20000);
        final_checks();
        if (comp_pulses[0] != 13)
            fail($sformatf("%0d completion pulses, expected 13", comp_pulses[0]));
        end_test();
    endtask

    task automatic test_wrr();
        int unsigned unused_tag;
        int          expect_share[4];
        int          window;
        int          counts      [4];
        begin_test("wrr_shares");
        define_table(1, 0, `LG_FMT_BF16, 1);
        p_bag_ready = 100;
        bag_lat_max = 4;
        lanes       = 64;
        for (int q = 0; q < 4; q++) begin
            setup_queue(q, 4, 4, 1 << q);
            command(q, `LG_QC_RESUME);
        end
        // Hold grants until every queue has two jobs admitted
        p_bag_ready = 0;
        for (int q = 0; q < 4; q++) begin
            submit(q, gather_desc(1, 800), unused_tag);
            submit(q, gather_desc(1, 800), unused_tag);
        end
        tick(300);
        grant_log.delete();
        p_bag_ready = 100;
        window      = 1500;
        while (grant_log.size() < window) tick();
        counts = '{0, 0, 0, 0};
        for (int i = 0; i < window; i++) counts[grant_log[i]]++;
        // Weights 1, 2, 4 and 8 give shares of 1/15 to 8/15 while all are backlogged
        for (int q = 0; q < 4; q++) begin
            expect_share[q] = window * (1 << q) / 15;
            $display("  queue %0d weight %0d: %0d grants of %0d, expected %0d", q, 1 << q,
                     counts[q], window, expect_share[q]);
            if (counts[q] < expect_share[q] - window / 100 || counts[q] > expect_share[q] + window / 100) begin
                fail($sformatf(
                     "queue %0d got %0d grants, expected %0d within 1%%",
                     q,
                     counts[q],
                     expect_share[q]
                     ));
            end
        end
        wait_records(100000);
        final_checks();
        end_test();
    endtask

    task automatic test_wrr_backpressure();
        int unsigned unused_tag;
        int          counts     [4];
        int          window;
        begin_test("wrr_backpressure");
        define_table(1, 0, `LG_FMT_BF16, 1);
        p_bag_ready = 0;
        lanes       = 64;
        bag_lat_max = 4;
        for (int q = 0; q < 4; q++) begin
            setup_queue(q, 4, 4, (q == 0) ? 3 : (q == 1) ? 5 : (q == 2) ? 1 : 6);
            command(q, `LG_QC_RESUME);
            submit(q, gather_desc(1, 600), unused_tag);
            submit(q, gather_desc(1, 600), unused_tag);
        end
        tick(300);
        grant_log.delete();
        p_bag_ready = 40;
        window      = 1500;
        while (grant_log.size() < window) tick();
        counts = '{0, 0, 0, 0};
        for (int i = 0; i < window; i++) counts[grant_log[i]]++;
        for (int q = 0; q < 4; q++) begin
            int w;
            int e;
            w = (q == 0) ? 3 : (q == 1) ? 5 : (q == 2) ? 1 : 6;
            e = window * w / 15;
            $display("  queue %0d weight %0d: %0d grants of %0d, expected %0d", q, w, counts[q],
                     window, e);
            if (counts[q] < e - window / 100 || counts[q] > e + window / 100)
                fail($sformatf("queue %0d share %0d, expected %0d", q, counts[q], e));
        end
        wait_records(100000);
        final_checks();
        end_test();
    endtask

    task automatic test_ring_wrap();
        int unsigned unused_tag;
        begin_test("ring_wrap");
        define_table(9, 0, `LG_FMT_FP16, 3);
        setup_queue(5, 2, 2, 2);
        setup_queue(6, 0, 1, 3);
        command(5, `LG_QC_RESUME);
        command(6, `LG_QC_RESUME);
        p_cmp_ready = 40;
        for (int i = 0; i < 25; i++) begin
            submit(5, gather_desc(9, $urandom_range(4, 0)), unused_tag);
            submit(6, gather_desc(9, $urandom_range(3, 1)), unused_tag);
        end
        wait_records(50000);
        final_checks();
        if (sq_tail[5] != 25 || rec_count[5] != 25) fail("queue 5 did not take 25 jobs");
        end_test();
    endtask

    task automatic test_fence();
        int unsigned unused_tag;
        desc_t       d;
        begin_test("fence");
        define_table(2, 0, `LG_FMT_FP32, 5);
        setup_queue(1, 4, 4, 1);
        setup_queue(2, 4, 4, 1);
        command(1, `LG_QC_RESUME);
        command(2, `LG_QC_RESUME);
        bag_lat_max = 200;
        // A long job, a rejected descriptor, a short job, then a FENCE job
        submit(1, gather_desc(2, 30), unused_tag);
        d     = gather_desc(2, 3);
        d.oob = 3;
        submit(1, d, unused_tag);
        submit(1, gather_desc(2, 2), unused_tag);
        d       = gather_desc(2, 2);
        d.flags = d.flags | 1;
        submit(1, d, unused_tag);
        submit(1, gather_desc(2, 2), unused_tag);
        // Another queue is not held by the fence
        for (int i = 0; i < 6; i++) submit(2, gather_desc(2, 2), unused_tag);
        wait_records(100000);
        final_checks();
        end_test();
    endtask

    task automatic test_rejects(bit upd);
        int unsigned unused_tag;
        desc_t       d;
        begin_test(upd ? "reject_causes" : "reject_no_update", upd);
        define_table(4, 0, `LG_FMT_FP32, 11);
        define_table(5, 0, `LG_FMT_INT8, 12);
        define_table(6, 0, `LG_FMT_FP8, 13);
        define_table(7, 0, `LG_FMT_INT4, 14);
        define_table(8, 0, `LG_FMT_BF16, 15);
        setup_queue(3, 4, 3, 1);
        command(3, `LG_QC_RESUME);
        // FIELD
        d    = gather_desc(4, 2);
        d.op = 2;
        submit(3, d, unused_tag);
        d    = gather_desc(4, 2);
        d.op = 255;
        submit(3, d, unused_tag);
        d     = gather_desc(4, 2);
        d.oob = 3;
        submit(3, d, unused_tag);
        // TABLE
        d = gather_desc(20, 2);
        submit(3, d, unused_tag);
        d = gather_desc(63, 0);
        submit(3, d, unused_tag);
        // ALIGN, one field at a time
        d          = gather_desc(4, 2);
        d.flags    = 0;
        d.idx_base = 64'h1002;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.flags    = 2;
        d.idx_base = 64'h1004;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.flags    = 2;
        d.off_base = 64'h2004;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.flags    = 0;
        d.off_base = 64'h2001;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.wgt_base = 64'h3002;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.out_base = 64'h4001;
        submit(3, d, unused_tag);
        d            = gather_desc(4, 2);
        d.state_base = 64'h5003;
        submit(3, d, unused_tag);
        d            = gather_desc(4, 2);
        d.out_stride = 130;
        submit(3, d, unused_tag);
        d          = gather_desc(4, 2);
        d.err_base = 64'h6008;
        submit(3, d, unused_tag);
        // Aligned cases that must pass
        d          = gather_desc(4, 1);
        d.flags    = 0;
        d.idx_base = 64'h1004;
        d.off_base = 64'h2004;
        submit(3, d, unused_tag);
        // UPDATE on formats without write support, and on ones with it
        d    = gather_desc(5, 0);
        d.op = 1;
        submit(3, d, unused_tag);
        d    = gather_desc(6, 0);
        d.op = 1;
        submit(3, d, unused_tag);
        d    = gather_desc(7, 0);
        d.op = 1;
        submit(3, d, unused_tag);
        d    = gather_desc(8, 0);
        d.op = 1;
        submit(3, d, unused_tag);
        d    = gather_desc(4, 0);
        d.op = 1;
        submit(3, d, unused_tag);
        // Good jobs in between
        submit(3, gather_desc(4, 3), unused_tag);
        submit(3, gather_desc(5, 2), unused_tag);
        wait_records(50000);
        final_checks();
        foreach (tj[t]) begin
            if (tj[t].cause != 0 && tj[t].admitted) fail("a rejected job was admitted");
        end
        end_test();
    endtask

    task automatic test_pause_drain();
        int unsigned unused_tag;
        int          head;
        int          taken;
        begin_test("pause_resume_drain");
        define_table(10, 0, `LG_FMT_FP32, 2);
        setup_queue(4, 4, 4, 1);
        setup_queue(7, 4, 4, 1);
        command(4, `LG_QC_RESUME);
        command(7, `LG_QC_RESUME);
        bag_lat_max = 60;
        lanes       = 2;
        submit(4, gather_desc(10, 40), unused_tag);
        submit(4, gather_desc(10, 40), unused_tag);
        submit(4, gather_desc(10, 5), unused_tag);
        submit(4, gather_desc(10, 5), unused_tag);
        for (int i = 0; i < 10; i++) submit(7, gather_desc(10, 8), unused_tag);
        tick(100);

        // Pause: no admission and no new grant once the offer in hand is taken
        command(4, `LG_QC_PAUSE);
        if (state_of(4) != `LG_QS_PAUSED) fail("PAUSE did not give PAUSED");
        if (q_frame_en[4]) fail("frame enable set while PAUSED");
        while (bag_valid && bag_job / 2 == 4) tick();
        tick();
        head  = sq_head_of(4);
        taken = grants[4];
        tick(600);
        if (grants[4] > taken) fail($sformatf("%0d bags granted while PAUSED", grants[4] - taken));
        if (sq_head_of(4) != head) fail("a job was admitted while PAUSED");
        if (framed_of(4) != 0) fail("framed bags did not finish while PAUSED");

        // Resume
        command(4, `LG_QC_RESUME);
        if (state_of(4) != `LG_QS_RUNNING) fail("RESUME did not give RUNNING");
        tick(200);

        // Drain: admitted jobs finish, nothing new is admitted, then IDLE
        command(4, `LG_QC_DRAIN);
        if (state_of(4) != `LG_QS_DRAINING) fail("DRAIN did not give DRAINING");
        head = sq_head_of(4);
        for (int i = 0; i < 3; i++) submit(4, gather_desc(10, 2), unused_tag);
        begin
            int waited;
            waited = 0;
            while (state_of(
                4
            ) == `LG_QS_DRAINING && waited < 20000) begin
                tick();
                waited++;
            end
        end
        if (state_of(4) != `LG_QS_IDLE) fail("DRAINING did not reach IDLE");
        if (q_job_busy[9:8] != 0) fail("IDLE with a busy job slot");
        if (sq_head_of(4) != head) fail("a job was admitted while DRAINING");
        tick(100);
        if (sq_head_of(4) != head) fail("a job was admitted while IDLE");

        // Pause of a paused queue's drain, then resume to finish
        command(4, `LG_QC_RESUME);
        tick(50);
        command(4, `LG_QC_PAUSE);
        command(4, `LG_QC_DRAIN);
        if (state_of(4) != `LG_QS_DRAINING) fail("DRAIN from PAUSED did not give DRAINING");
        command(4, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_pause_quiet();
        int unsigned unused_tag;
        begin_test("pause_quiet_staged");
        define_table(10, 0, `LG_FMT_FP32, 2);
        setup_queue(4, 4, 4, 1);
        command(4, `LG_QC_RESUME);
        // Two lanes, so that granted bags wait staged in the index unit
        lanes       = 2;
        bag_lat_max = 60;
        submit(4, gather_desc(10, 40), unused_tag);
        tick(200);
        if (staged_of(4) == 0) fail("test set-up left no staged bag");
        begin
            int given;
            given = unstages;
            command(4, `LG_QC_PAUSE);
            tick(600);
            if (unstages != given + 1) fail("PAUSE did not give back the staged bags once");
        end
        if (framed_of(4) != 0) fail("framed bags did not finish while PAUSED");
        if (staged_of(4) != 0) fail($sformatf("%0d bags still staged while PAUSED", staged_of(4)));
        if (!q_quiet[4]) fail("Q_STATUS.quiet clear while PAUSED with no framed bag");
        command(4, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    // A queue never has more than eight bags staged, so a paused queue
    // leaves the index unit room for the others
    task automatic test_stage_cap();
        int unsigned unused_tag;
        begin_test("stage_cap");
        define_table(12, 0, `LG_FMT_FP32, 2);
        setup_queue(2, 4, 4, 1);
        setup_queue(5, 4, 4, 1);
        command(2, `LG_QC_RESUME);
        command(5, `LG_QC_RESUME);
        p_bag_ready = 100;
        hold_index  = 1;
        submit(2, gather_desc(12, 40), unused_tag);
        tick(300);
        if (grants[2] != 8)
            fail($sformatf("queue 2 got %0d grants with nothing framed, expected 8", grants[2]));
        if (bag_valid) fail("a grant is offered past the staging cap");
        command(2, `LG_QC_PAUSE);
        submit(5, gather_desc(12, 30), unused_tag);
        hold_index = 0;
        tick(3000);
        if (grants[5] != 30)
            fail($sformatf("queue 5 got %0d of 30 grants while queue 2 was paused", grants[5]));
        if (grants[2] != 0 || staged_of(2) != 0)
            fail("paused queue 2 did not give back its eight staged bags");
        command(2, `LG_QC_RESUME);
        wait_records(50000);
        if (grants[2] != 40) fail($sformatf("queue 2 got %0d of 40 grants", grants[2]));
        final_checks();
        end_test();
    endtask

    // Staged bags given back at PAUSE span two jobs of the queue, and are
    // granted again after RESUME in job order and bag order
    task automatic test_pause_give_back();
        int unsigned unused_tag;
        begin_test("pause_give_back");
        define_table(12, 0, `LG_FMT_FP32, 2);
        setup_queue(3, 4, 4, 1);
        setup_queue(9, 4, 4, 1);
        command(3, `LG_QC_RESUME);
        command(9, `LG_QC_RESUME);
        p_bag_ready = 100;
        hold_index  = 1;
        submit(3, gather_desc(12, 3), unused_tag);
        submit(3, gather_desc(12, 20), unused_tag);
        tick(300);
        if (staged_of(3) != 8)
            fail($sformatf("test set-up staged %0d bags of queue 3, expected 8", staged_of(3)));
        command(3, `LG_QC_PAUSE);
        tick(20);
        if (staged_of(3) != 0) fail("PAUSE did not give back the staged bags");
        if (unstages != 1) fail($sformatf("%0d give-backs, expected 1", unstages));
        // Another queue stages and frames while queue 3 is paused
        submit(9, gather_desc(12, 12), unused_tag);
        hold_index = 0;
        tick(2000);
        if (grants[9] != 12)
            fail($sformatf("queue 9 got %0d of 12 grants while queue 3 was paused", grants[9]));
        if (grants[3] != 0) fail("a bag of paused queue 3 was granted");
        command(3, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_job_order();
        int unsigned unused_tag;
        begin_test("job_order");
        define_table(11, 0, `LG_FMT_FP32, 2);
        setup_queue(6, 4, 4, 1);
        command(6, `LG_QC_RESUME);
        p_bag_ready = 0;
        // Slot 0 gets a short job and slot 1 a long one; the third job takes
        // slot 0 again and must wait behind the older job in slot 1
        submit(6, gather_desc(11, 1), unused_tag);
        submit(6, gather_desc(11, 30), unused_tag);
        submit(6, gather_desc(11, 30), unused_tag);
        tick(100);
        p_bag_ready = 100;
        while (grants[6] == 0) tick();
        p_bag_ready = 0;
        tick(400);
        if (!q_job_busy[12] || !q_job_busy[13]) fail("test set-up did not refill slot 0");
        p_bag_ready = 30;
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_abort_framed();
        int unsigned unused_tag;
        begin_test("abort_framed_job");
        define_table(15, 0, `LG_FMT_FP32, 6);
        setup_queue(11, 4, 4, 1);
        command(11, `LG_QC_RESUME);
        // Every bag is framed when the abort comes, and ends with its
        // abort record before the abort is done; the job is still ABORTED
        bag_lat_max = 3000;
        submit(11, gather_desc(15, 4), unused_tag);
        while (framed_of(11) < 4) tick();
        command(11, `LG_QC_ABORT);
        begin
            int waited;
            waited = 0;
            while (state_of(
                11
            ) != `LG_QS_ABORTED && waited < 5000) begin
                tick();
                waited++;
            end
        end
        if (state_of(11) != `LG_QS_ABORTED) fail("abort did not reach ABORTED");
        if (!tj[submitted[11][0]].aborted) fail("test did not abort the job");
        command(11, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_cq_full();
        int unsigned unused_tag;
        begin_test("cq_full");
        define_table(12, 0, `LG_FMT_FP32, 4);
        setup_queue(8, 4, 1, 1);
        auto_consume[8] = 0;
        command(8, `LG_QC_RESUME);
        for (int i = 0; i < 6; i++) submit(8, gather_desc(12, 1), unused_tag);
        tick(2000);
        // Two ring entries: two jobs admitted and completed, the rest wait
        if (rec_count[8] != 2)
            fail($sformatf("%0d records with a two-entry ring and no consumer", rec_count[8]));
        if (sq_head_of(8) != 2)
            fail($sformatf("SQ_HEAD %0d with a full completion ring", sq_head_of(8)));
        cq_head[8] = 1;
        tick(2000);
        if (rec_count[8] != 3)
            fail($sformatf("%0d records after one entry was consumed", rec_count[8]));
        auto_consume[8] = 1;
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_desc_error();
        int unsigned     unused_tag;
        int              q;
        longint unsigned a;
        begin_test("descriptor_read_error");
        define_table(13, 0, `LG_FMT_FP32, 4);
        q = 9;
        setup_queue(q, 3, 4, 1);
        command(q, `LG_QC_RESUME);
        submit(q, gather_desc(13, 30), unused_tag);
        bag_lat_max = 100;
        tick(50);
        // The second descriptor fails on its second beat
        a              = sq_base[q] + 128 + 64;
        rd_err_beat[a] = 1;
        submit(q, gather_desc(13, 2), unused_tag);
        submit(q, gather_desc(13, 2), unused_tag);
        begin
            int waited;
            waited = 0;
            while (state_of(
                q
            ) != `LG_QS_ERROR && waited < 5000) begin
                tick();
                waited++;
            end
        end
        tick(2);
        if (state_of(q) != `LG_QS_ERROR) fail("descriptor read error did not give ERROR");
        if (cause_of(q) != `LG_QE_DESC_READ) fail($sformatf("error cause %0d", cause_of(q)));
        if (err_pulses != 1) fail($sformatf("%0d error pulses", err_pulses));
        if (sq_head_of(q) != 1)
            fail($sformatf("SQ_HEAD %0d after a failed read of descriptor 1", sq_head_of(q)));
        // The admitted job runs to completion in ERROR
        tick(3000);
        if (!tj[submitted[q][0]].cmp_done_seen) fail("the admitted job did not complete in ERROR");
        if (sq_head_of(q) != 1) fail("a job was admitted in ERROR");
        rd_err_beat.delete();
        command(q, `LG_QC_RESUME);
        if (cause_of(q) != 0) fail("RESUME did not clear the error cause");
        wait_records(50000);

        // An error on the first beat of descriptor 3
        rd_err_beat[sq_base[q]+3*128] = 1;
        submit(q, gather_desc(13, 2), unused_tag);
        begin
            int waited;
            waited = 0;
            while (state_of(
                q
            ) != `LG_QS_ERROR && waited < 5000) begin
                tick();
                waited++;
            end
        end
        tick(2);
        if (state_of(q) != `LG_QS_ERROR) fail("first-beat read error did not give ERROR");
        if (err_pulses != 2) fail($sformatf("%0d error pulses after the second error", err_pulses));
        if (sq_head_of(q) != 3)
            fail($sformatf("SQ_HEAD %0d after a failed read of descriptor 3", sq_head_of(q)));
        rd_err_beat.delete();
        command(q, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_cmp_error();
        int unsigned unused_tag;
        int          q;
        begin_test("completion_write_error");
        define_table(14, 0, `LG_FMT_FP32, 4);
        q = 10;
        setup_queue(q, 4, 4, 1);
        command(q, `LG_QC_RESUME);
        wr_err_addr[cq_base[q]+32] = 1;
        for (int i = 0; i < 4; i++) submit(q, gather_desc(14, 2), unused_tag);
        begin
            int waited;
            waited = 0;
            while (state_of(
                q
            ) != `LG_QS_ERROR && waited < 5000) begin
                tick();
                waited++;
            end
        end
        tick(500);
        if (state_of(q) != `LG_QS_ERROR) fail("record write error did not give ERROR");
        if (cause_of(q) != `LG_QE_CMPL_WRITE) fail($sformatf("error cause %0d", cause_of(q)));
        if (err_pulses != 1) fail($sformatf("%0d error pulses", err_pulses));
        if (comp_pulses[q] != rec_count[q] - 1) fail("completion pulse for a failed record write");
        command(q, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    // Write responses held back while four queues produce 48 REJECTED
    // records, more than lg_queue can have waiting for a response. Every
    // response must still move the tail of the queue whose record it answers.
    task automatic test_cmp_backlog();
        int unsigned unused_tag;
        int          queues     [4] = '{1, 2, 5, 9};
        begin_test("completion_backlog");
        foreach (queues[i]) begin
            setup_queue(queues[i], 4, 4, 1);
            command(queues[i], `LG_QC_RESUME);
        end
        cmp_hold    = 1;
        p_cmp_ready = 100;
        for (int i = 0; i < 12; i++) begin
            foreach (queues[k]) submit(queues[k], gather_desc(20, 2), unused_tag);
        end
        tick(3000);
        foreach (queues[i]) begin
            if (cq_tail_of(queues[i]) != 0)
                fail($sformatf("CQ_TAIL of queue %0d moved without a write response", queues[i]));
        end
        cmp_hold = 0;
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_abort();
        int unsigned unused_tag;
        desc_t       d;
        begin_test("abort");
        define_table(15, 0, `LG_FMT_FP32, 6);
        setup_queue(11, 4, 4, 1);
        setup_queue(12, 4, 4, 1);
        command(11, `LG_QC_RESUME);
        command(12, `LG_QC_RESUME);
        bag_lat_max = 80;
        submit(11, gather_desc(15, 60), unused_tag);
        submit(11, gather_desc(15, 60), unused_tag);
        submit(11, gather_desc(15, 3), unused_tag);
        for (int i = 0; i < 8; i++) submit(12, gather_desc(15, 6), unused_tag);
        tick(300);
        command(11, `LG_QC_ABORT);
        if (state_of(11) != `LG_QS_ABORTING) fail("ABORT did not give ABORTING");
        begin
            int waited;
            waited = 0;
            while (state_of(
                11
            ) != `LG_QS_ABORTED && waited < 5000) begin
                tick();
                waited++;
            end
        end
        if (state_of(11) != `LG_QS_ABORTED) fail("abort did not reach ABORTED");
        // ABORTED shows only once the ABORTED records are written and the slots are free
        if (q_job_busy[23:22] != 0) fail("ABORTED with a job slot of the queue still busy");
        tick(2);
        if (abort_pulses != 1)
            fail($sformatf("%0d abort-finished pulses, expected 1", abort_pulses));
        if (!tj[submitted[11][0]].aborted || !tj[submitted[11][1]].aborted)
            fail("test did not abort both jobs");
        // Abort of an ERROR queue and resume after ABORTED continue from SQ_HEAD
        command(11, `LG_QC_RESUME);
        // An UPDATE job aborted before its update finishes
        d            = gather_desc(15, 0);
        d.op         = 1;
        p_ujob_ready = 0;
        submit(11, d, unused_tag);
        tick(200);
        command(11, `LG_QC_ABORT);
        p_ujob_ready = 70;
        tick(300);
        command(11, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        if (aborts_done != 2) fail($sformatf("%0d aborts completed", aborts_done));
        if (abort_pulses != 2)
            fail($sformatf("%0d abort-finished pulses, expected 2", abort_pulses));
        end_test();
    endtask

    task automatic wait_state(int q, logic [`LG_QS_W-1:0] state, int limit);
        int waited;
        waited = 0;
        while (state_of(
            q
        ) != state && waited < limit) begin
            tick();
            waited++;
        end
        if (state_of(q) != state) fail($sformatf("queue %0d did not reach state %0d", q, state));
    endtask

    // Aborts of three queues in consecutive cycles, and one more while
    // those still run, each finishing on its own
    task automatic test_abort_together();
        int unsigned unused_tag;
        begin_test("abort_together");
        define_table(15, 0, `LG_FMT_FP32, 6);
        for (int q = 2; q <= 8; q++) begin
            setup_queue(q, 4, 4, 1);
            command(q, `LG_QC_RESUME);
        end
        bag_lat_max = 600;
        for (int q = 2; q <= 8; q++) begin
            submit(q, gather_desc(15, 40), unused_tag);
            submit(q, gather_desc(15, 10), unused_tag);
        end
        while (framed.size() < lanes) tick();
        tick(50);
        command(3, `LG_QC_ABORT);
        command(4, `LG_QC_ABORT);
        command(5, `LG_QC_ABORT);
        tick(30);
        if (state_of(3) != `LG_QS_ABORTING || state_of(5) != `LG_QS_ABORTING) begin
            fail("first aborts finished before their framed bags ended");
        end
        command(7, `LG_QC_ABORT);
        for (int q = 3; q <= 7; q += 2) wait_state(q, `LG_QS_ABORTED, 20000);
        wait_state(4, `LG_QS_ABORTED, 20000);
        if (aborts_done != 4) fail($sformatf("%0d aborts completed, expected 4", aborts_done));
        if (abort_overlap == 0) fail("no abort request came while another abort ran");
        for (int q = 3; q <= 7; q++) begin
            if (q != 6 && (!tj[submitted[q][0]].aborted || !tj[submitted[q][1]].aborted)) begin
                fail($sformatf("queue %0d jobs not both aborted", q));
            end
        end
        tick(2);
        if (abort_pulses != 4)
            fail($sformatf("%0d abort-finished pulses, expected 4", abort_pulses));
        for (int q = 3; q <= 7; q++) if (q != 6) command(q, `LG_QC_RESUME);
        wait_records(100000);
        final_checks();
        end_test();
    endtask

    // An update job on offer while its queue is aborted stays on offer until
    // lg_update takes it, and the abort waits for the take
    task automatic test_abort_update_offer();
        int unsigned unused_tag;
        desc_t       d;
        begin_test("abort_update_offer");
        define_table(15, 0, `LG_FMT_FP32, 6);
        setup_queue(9, 4, 4, 1);
        setup_queue(10, 4, 4, 1);
        command(9, `LG_QC_RESUME);
        command(10, `LG_QC_RESUME);
        d            = gather_desc(15, 0);
        d.op         = 1;
        p_ujob_ready = 0;
        submit(9, d, unused_tag);
        while (!ujob_valid) tick();
        bag_lat_max = 300;
        submit(10, gather_desc(15, 20), unused_tag);
        tick(20);
        command(9, `LG_QC_ABORT);
        command(10, `LG_QC_ABORT);
        tick(400);
        if (!ujob_valid || int'(ujob_job) / 2 != 9)
            fail("update job of the aborted queue left the offer untaken");
        if (state_of(9) != `LG_QS_ABORTING)
            fail("abort finished with its update job still on offer");
        wait_state(10, `LG_QS_ABORTED, 20000);
        p_ujob_ready = 70;
        wait_state(9, `LG_QS_ABORTED, 2000);
        if (update_cancels != 1)
            fail($sformatf("%0d update jobs cancelled, expected 1", update_cancels));
        if (!tj[submitted[9][0]].aborted) fail("update job not aborted");
        command(9, `LG_QC_RESUME);
        command(10, `LG_QC_RESUME);
        wait_records(50000);
        final_checks();
        if (aborts_done != 2) fail($sformatf("%0d aborts completed, expected 2", aborts_done));
        end_test();
    endtask

    task automatic test_update();
        int unsigned unused_tag;
        desc_t       d;
        begin_test("update_jobs");
        define_table(16, 0, `LG_FMT_FP32, 1);
        define_table(17, 0, `LG_FMT_FP16, 2);
        setup_queue(13, 4, 4, 1);
        command(13, `LG_QC_RESUME);
        p_ustatus_err = 30;
        for (int i = 0; i < 10; i++) begin
            d      = gather_desc((i % 2 != 0) ? 16 : 17, 0);
            d.op   = ($urandom_range(2, 0) != 0) ? 1 : 0;
            d.bags = (d.op != 0) ? $urandom : $urandom_range(4, 0);
            submit(13, d, unused_tag);
        end
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_generations();
        int unsigned unused_tag;
        begin_test("generation_capture");
        define_table(20, 0, `LG_FMT_FP32, 100);
        define_table(20, 1, `LG_FMT_FP32, 101);
        setup_queue(14, 4, 4, 1);
        setup_queue(15, 4, 4, 1);
        command(14, `LG_QC_RESUME);
        command(15, `LG_QC_RESUME);
        fork
            begin
                for (int i = 0; i < 30; i++) begin
                    submit(14, gather_desc(20, $urandom_range(3, 0)), unused_tag);
                    submit(15, gather_desc(20, $urandom_range(3, 0)), unused_tag);
                end
            end
            begin
                // Flip the live slot between admissions, in adjacent cycles too
                for (int i = 0; i < 200; i++) begin
                    tick($urandom_range(8, 1));
                    live[20] = !live[20];
                end
            end
        join
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    task automatic test_random();
        int unsigned unused_tag;
        desc_t       d;
        begin_test("random_mix");
        for (int t = 0; t < 8; t++) define_table(t, 0, 3'(t % 6), t);
        p_bag_err     = 10;
        p_ustatus_err = 20;
        p_sq_ready    = 50;
        p_bag_ready   = 50;
        p_cmp_ready   = 50;
        for (int q = 0; q < NQ; q++) begin
            setup_queue(q, $urandom_range(3, 0), $urandom_range(3, 0), $urandom_range(15, 1));
            command(q, `LG_QC_RESUME);
        end
        for (int i = 0; i < 300; i++) begin
            int q;
            q = $urandom_range(NQ - 1, 0);
            d = gather_desc($urandom_range(9, 0), $urandom_range(5, 0));
            if ($urandom_range(9, 0) == 0) d.op = 1;
            if ($urandom_range(19, 0) == 0) d.oob = 3;
            if ($urandom_range(19, 0) == 0) d.err_base = d.err_base | 8;
            if ($urandom_range(9, 0) == 0) d.flags = d.flags | 1;
            submit(q, d, unused_tag);
            if ($urandom_range(3, 0) == 0) tick();
        end
        wait_records(200000);
        final_checks();
        end_test();
    endtask

    task automatic test_reset();
        int unsigned unused_tag;
        begin_test("reset_mid_traffic");
        define_table(30, 0, `LG_FMT_FP32, 9);
        setup_queue(0, 4, 4, 1);
        command(0, `LG_QC_RESUME);
        for (int i = 0; i < 6; i++) submit(0, gather_desc(30, 20), unused_tag);
        tick(400);
        // Reset in mid-traffic; the peers are reset with the unit
        rst_n = 1'b0;
        tick(3);
        for (int q = 0; q < NQ; q++) begin
            if (state_of(q) != `LG_QS_IDLE) fail("queue not IDLE in reset");
            if (sq_head_of(q) != 0 || cq_tail_of(q) != 0) fail("ring indices not zero in reset");
        end
        if (q_job_busy != 0) fail("job slots busy in reset");

        // Restart with the doorbell rung in the first cycles after reset,
        // before init done: nothing is read or admitted until then
        reset_all(1, 0);
        define_table(30, 0, `LG_FMT_FP32, 9);
        setup_queue(0, 4, 4, 1);
        command(0, `LG_QC_RESUME);
        submit(0, gather_desc(30, 2), unused_tag);
        tick(100);
        if (sq_requests != 0) fail("descriptor read before init done");
        if (adm_count != 0) fail("admission before init done");
        trk_init_done = 1'b1;
        wait_records(20000);
        final_checks();
        end_test();
    endtask

    // Wait for the context write of a job of queue q and return at the first
    // negative edge after it, when the job's slot has just turned valid
    task automatic wait_admission(int q, output int job);
        while (!(jctx_valid && int'(jctx_job) / 2 == q)) tick();
        job = int'(jctx_job);
        tick();
        if (!job_valid[job])
            fail($sformatf("job slot %0d not valid in the cycle after its write", job));
    endtask

    // Drain and abort written in the cycle after an admission, with no other
    // job in the queue: the queue must count the new job at once
    task automatic test_command_after_admit(bit abort);
        int unsigned tag;
        int          job;
        begin_test(abort ? "abort_after_admission" : "drain_after_admission");
        define_table(12, 0, `LG_FMT_FP32, 3);
        setup_queue(6, 4, 4, 1);
        command(6, `LG_QC_RESUME);
        bag_lat_max = 100;
        submit(6, gather_desc(12, 12), tag);
        wait_admission(6, job);
        if (tj[tag].job != job) fail("the submitted job is not the one admitted");
        command(6, abort ? `LG_QC_ABORT : `LG_QC_DRAIN);
        if (state_of(6) != (abort ? `LG_QS_ABORTING : `LG_QS_DRAINING))
            fail("command did not take effect");
        tick(3);
        if (state_of(6) != (abort ? `LG_QS_ABORTING : `LG_QS_DRAINING)) begin
            fail("queue left its command state with the new job still open");
        end
        wait_state(6, abort ? `LG_QS_ABORTED : `LG_QS_IDLE, 20000);
        if (!tj[tag].cmp_done_seen)
            fail("queue finished its command before the new job's record was written");
        if (abort) begin
            if (tj[tag].rec_status != int'(`LG_CS_ABORTED))
                fail($sformatf("new job ended with status %0d, not ABORTED", tj[tag].rec_status));
            command(6, `LG_QC_RESUME);
        end else begin
            if (tj[tag].rec_status != int'(`LG_CS_OK))
                fail($sformatf("drained job ended with status %0d", tj[tag].rec_status));
            if (tj[tag].done != 12)
                fail($sformatf("drained job ended after %0d of 12 bags", tj[tag].done));
        end
        wait_records(20000);
        final_checks();
        end_test();
    endtask

    // Back-to-back jobs in one job slot, each admitted on the other
    // generation slot of the table. FENCE holds each job until the record of
    // the one before is written, so every job lands in the slot just freed.
    task automatic test_slot_generations();
        int unsigned tags      [8];
        int          job;
        int          first_job;
        desc_t       d;
        begin_test("slot_reuse_generations");
        define_table(21, 0, `LG_FMT_FP32, 40);
        define_table(21, 1, `LG_FMT_FP32, 41);
        setup_queue(8, 4, 4, 1);
        command(8, `LG_QC_RESUME);
        bag_lat_max = 10;
        cmp_lat_max = 4;
        p_cmp_ready = 100;
        for (int i = 0; i < 8; i++) begin
            d       = gather_desc(21, $urandom_range(3, 1));
            d.flags = d.flags | 1;
            submit(8, d, tags[i]);
        end
        for (int i = 0; i < 8; i++) begin
            wait_admission(8, job);
            if (i == 0) first_job = job;
            else if (job != first_job)
                fail($sformatf("job %0d admitted into slot %0d, not %0d", i, job, first_job));
            if (tj[tags[i]].gen != 40 + (i % 2))
                fail($sformatf("job %0d admitted on generation %0d", i, tj[tags[i]].gen));
            // Switch generations while the job runs, so the next one takes the other slot
            live[21] = !live[21];
        end
        wait_records(20000);
        for (int i = 0; i < 8; i++) begin
            if (tj[tags[i]].rec_gen != 40 + (i % 2)) begin
                fail($sformatf(
                     "record of job %0d names generation %0d, expected %0d",
                     i,
                     tj[tags[i]].rec_gen,
                     40 + (i % 2)
                     ));
            end
        end
        final_checks();
        end_test();
    endtask

    // Wait until every job of queues first to last has ended all its bags
    task automatic wait_bags_done(int first, int last, int limit);
        int waited;
        bit open;
        waited = 0;
        do begin
            open = 0;
            foreach (tj[tag]) begin
                if (tj[tag].queue >= first && tj[tag].queue <= last && tj[tag].cause == 0
                    && tj[tag].done < int'(tj[tag].d.bags))
                    open = 1;
            end
            if (open) tick();
            waited++;
        end while (open && waited < limit);
        if (open) fail($sformatf("jobs of queues %0d to %0d did not end their bags", first, last));
    endtask

    // Other records written ahead of the last of the given ones, counted
    // from position start of the record log
    function automatic int records_ahead(int start, int unsigned tags[$]);
        int last;
        int ahead;
        last = -1;
        for (int i = start; i < record_tags.size(); i++) begin
            foreach (tags[k]) if (record_tags[i] == tags[k]) last = i;
        end
        if (last < 0) return -1;
        ahead = 0;
        for (int i = start; i < last; i++) begin
            bit own;
            own = 0;
            foreach (tags[k]) if (record_tags[i] == tags[k]) own = 1;
            if (!own) ahead++;
        end
        return ahead;
    endfunction

    // Queues 1 to 15 end their jobs while no record can be written, so 30
    // records wait and two of them sit in the record pipeline. Queue 0 is
    // aborted then. Once records are taken again its two ABORTED records
    // must follow the two in the pipeline, ahead of the 28 that wait.
    task automatic test_abort_records_first();
        int unsigned own   [$];
        int unsigned tag;
        int          start;
        int          ahead;
        begin_test("abort_records_first");
        define_table(9, 0, `LG_FMT_FP32, 2);
        p_cmp_ready = 0;
        for (int q = 0; q < NQ; q++) begin
            setup_queue(q, 4, 4, 1);
            command(q, `LG_QC_RESUME);
        end
        for (int k = 0; k < 2; k++) begin
            submit(0, gather_desc(9, 400), tag);
            own.push_back(tag);
        end
        for (int q = 1; q < NQ; q++) begin
            submit(q, gather_desc(9, 1), tag);
            submit(q, gather_desc(9, 1), tag);
        end
        wait_bags_done(1, NQ - 1, 20000);
        tick(20);
        foreach (own[k])
            if (tj[own[k]].done >= 400)
                fail("test set-up: a job of queue 0 ended before the abort");
        if (record_tags.size() != 0)
            fail("test set-up: a record was written while the port was held");
        command(0, `LG_QC_ABORT);
        for (int waited = 0; aborts_done == 0 && waited < 5000; waited++) tick();
        if (aborts_done == 0) fail("the units never reported the abort of queue 0 done");
        tick(10);
        start       = record_tags.size();
        p_cmp_ready = 100;
        wait_state(0, `LG_QS_ABORTED, 5000);
        ahead = records_ahead(start, own);
        $display("  %0d records of other queues written ahead of the ABORTED records", ahead);
        if (ahead < 0 || ahead > 2) begin
            fail($sformatf(
                 "%0d other records ahead of the ABORTED records, expected at most 2", ahead));
        end
        foreach (own[k])
            if (tj[own[k]].rec_status != int'(`LG_CS_ABORTED))
                fail("a job of queue 0 did not end ABORTED");
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    // The same with a rejected descriptor of queue 0 that waits for its
    // record when the abort is written. The admission holds the abort
    // request, so the REJECTED record must follow the two in the pipeline.
    task automatic test_abort_reject_first();
        int unsigned own   [$];
        int unsigned tag;
        int          start;
        int          ahead;
        begin_test("abort_reject_first");
        define_table(9, 0, `LG_FMT_FP32, 2);
        p_cmp_ready = 0;
        for (int q = 0; q < NQ; q++) begin
            setup_queue(q, 4, 4, 1);
            command(q, `LG_QC_RESUME);
        end
        for (int q = 1; q < NQ; q++) begin
            submit(q, gather_desc(9, 1), tag);
            submit(q, gather_desc(9, 1), tag);
        end
        wait_bags_done(1, NQ - 1, 20000);
        // Table 20 is not defined
        submit(0, gather_desc(20, 2), tag);
        own.push_back(tag);
        tick(50);
        command(0, `LG_QC_ABORT);
        tick(20);
        if (aborts_done != 0) fail("abort request sent while the admission of the queue waits");
        start       = record_tags.size();
        p_cmp_ready = 100;
        wait_state(0, `LG_QS_ABORTED, 5000);
        ahead = records_ahead(start, own);
        $display("  %0d records of other queues written ahead of the REJECTED record", ahead);
        if (ahead < 0 || ahead > 2) begin
            fail($sformatf(
                 "%0d other records ahead of the REJECTED record, expected at most 2", ahead));
        end
        wait_records(50000);
        final_checks();
        end_test();
    endtask

    // A descriptor read that lg_fetch has not taken when its queue stops is
    // withdrawn, so no read of an aborted queue starts after the abort. After
    // PAUSE and after the abort the read is asked for again on RESUME.
    task automatic test_abort_desc_read();
        int unsigned tag;
        begin_test("abort_descriptor_read");
        define_table(9, 0, `LG_FMT_FP32, 2);
        setup_queue(7, 4, 4, 1);
        p_sq_ready = 0;
        command(7, `LG_QC_RESUME);
        submit(7, gather_desc(9, 3), tag);
        tick(10);
        if (!(sq_req_valid && sq_req_queue == 4'd7))
            fail("test set-up: no descriptor read of queue 7 waits");
        command(7, `LG_QC_PAUSE);
        tick();
        if (sq_req_valid) fail("descriptor read still offered in the second cycle after PAUSE");
        command(7, `LG_QC_RESUME);
        tick(10);
        if (!(sq_req_valid && sq_req_queue == 4'd7))
            fail("descriptor read not asked for again after RESUME");
        command(7, `LG_QC_ABORT);
        tick();
        if (sq_req_valid) fail("descriptor read still offered in the second cycle after ABORT");
        wait_state(7, `LG_QS_ABORTED, 2000);
        p_sq_ready = 100;
        tick(100);
        if (sq_requests != 0)
            fail($sformatf("%0d descriptor reads taken for the aborted queue", sq_requests));
        if (sq_head_of(7) != 0) fail("SQ_HEAD moved past a descriptor that was never read");
        command(7, `LG_QC_RESUME);
        wait_records(20000);
        if (sq_requests != 1)
            fail($sformatf("%0d descriptor reads after RESUME, expected 1", sq_requests));
        if (tj[tag].rec_status != int'(`LG_CS_OK))
            fail($sformatf("job read after RESUME ended with status %0d", tj[tag].rec_status));
        final_checks();
        end_test();
    endtask

    string only;

    function automatic bit selected(string name);
        return only == "" || only == name;
    endfunction

    initial begin
        if (!$value$plusargs("test=%s", only)) only = "";
        passed   = 0;
        failed   = 0;
        cycle    = 0;
        next_tag = 1000;
        if (selected("basic")) test_basic();
        if (selected("wrr_shares")) test_wrr();
        if (selected("wrr_backpressure")) test_wrr_backpressure();
        if (selected("ring_wrap")) test_ring_wrap();
        if (selected("fence")) test_fence();
        if (selected("reject_causes")) test_rejects(1);
        if (selected("reject_no_update")) test_rejects(0);
        if (selected("pause_resume_drain")) test_pause_drain();
        if (selected("pause_quiet_staged")) test_pause_quiet();
        if (selected("stage_cap")) test_stage_cap();
        if (selected("pause_give_back")) test_pause_give_back();
        if (selected("job_order")) test_job_order();
        if (selected("abort_framed_job")) test_abort_framed();
        if (selected("cq_full")) test_cq_full();
        if (selected("descriptor_read_error")) test_desc_error();
        if (selected("completion_write_error")) test_cmp_error();
        if (selected("completion_backlog")) test_cmp_backlog();
        if (selected("abort")) test_abort();
        if (selected("abort_together")) test_abort_together();
        if (selected("abort_update_offer")) test_abort_update_offer();
        if (selected("update_jobs")) test_update();
        if (selected("generation_capture")) test_generations();
        if (selected("random_mix")) test_random();
        if (selected("reset_mid_traffic")) test_reset();
        if (selected("drain_after_admission")) test_command_after_admit(0);
        if (selected("abort_after_admission")) test_command_after_admit(1);
        if (selected("slot_reuse_generations")) test_slot_generations();
        if (selected("abort_records_first")) test_abort_records_first();
        if (selected("abort_reject_first")) test_abort_reject_first();
        if (selected("abort_descriptor_read")) test_abort_desc_read();
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $fatal(1, "lg_queue unit tests failed");
        $finish;
    end

endmodule
