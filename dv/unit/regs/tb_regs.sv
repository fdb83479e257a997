// Unit testbench for lg_regs and lg_reconf with behavioral peers
`include "lg_defines.vh"

module tb_regs;

    localparam int NQ = `LG_NUM_QUEUES;
    localparam int NT = `LG_NUM_TABLES;
    localparam logic [1:0] OKAY = `LG_AXI_RESP_OKAY;
    localparam logic [1:0] SLVERR = `LG_AXI_RESP_SLVERR;

    // Queue register offsets within a block
    localparam logic [15:0] Q_SQ_BASE_LO = 16'h00;
    localparam logic [15:0] Q_SQ_BASE_HI = 16'h04;
    localparam logic [15:0] Q_SQ_SIZE = 16'h08;
    localparam logic [15:0] Q_SQ_TAIL = 16'h0C;
    localparam logic [15:0] Q_SQ_HEAD = 16'h10;
    localparam logic [15:0] Q_CQ_BASE_LO = 16'h14;
    localparam logic [15:0] Q_CQ_BASE_HI = 16'h18;
    localparam logic [15:0] Q_CQ_SIZE = 16'h1C;
    localparam logic [15:0] Q_CQ_TAIL = 16'h20;
    localparam logic [15:0] Q_CQ_HEAD = 16'h24;
    localparam logic [15:0] Q_CMD = 16'h28;
    localparam logic [15:0] Q_STATUS = 16'h2C;
    localparam logic [15:0] Q_WEIGHT = 16'h30;

    logic clk;
    logic rst_n = 1'b0;

    initial begin
        clk = 1'b0;
        forever #5 clk = !clk;
    end

    // AXI4-Lite
    logic                         awvalid;
    logic                         awready;
    logic [`LG_AXIL_ADDR_W-1:0]   awaddr;
    logic [2:0]                   awprot;
    logic                         wvalid;
    logic                         wready;
    logic [31:0]                  wdata;
    logic [3:0]                   wstrb;
    logic                         bvalid;
    logic                         bready;
    logic [1:0]                   bresp;
    logic                         arvalid;
    logic                         arready;
    logic [`LG_AXIL_ADDR_W-1:0]   araddr;
    logic [2:0]                   arprot;
    logic                         rvalid;
    logic                         rready;
    logic [31:0]                  rdata;
    logic [1:0]                   rresp;
    logic                         irq;

    // Queue side
    logic [NQ*`LG_QCFG_W-1:0]     q_cfg;
    logic [NQ-1:0]                q_sq_reset;
    logic [NQ-1:0]                q_cq_reset;
    logic                         q_cmd_valid;
    logic [`LG_QUEUE_W-1:0]       q_cmd_queue;
    logic [`LG_QC_W-1:0]          q_cmd_op;
    logic [NQ*`LG_QS_W-1:0]       q_state;
    logic [NQ*16-1:0]             q_sq_head;
    logic [NQ*16-1:0]             q_cq_tail;
    logic [NQ*8-1:0]              q_err_cause;
    logic [NQ-1:0]                q_quiet;
    logic [`LG_NUM_JOBS-1:0]      q_job_busy;
    logic [NQ-1:0]                q_comp_pulse;
    logic                         q_err_pulse;
    logic                         adm_valid;
    logic [`LG_TABLE_W-1:0]       adm_table;
    logic                         adm_slot;
    logic                         adm_defined;
    logic [`LG_TD_W-1:0]          adm_desc;
    logic                         rel_valid;
    logic [`LG_TABLE_W-1:0]       rel_table;
    logic                         rel_slot;
    logic                         upd_present;
    logic                         trk_init_done;
    logic                         fetch_init_done;

    initial begin
        rel_valid = 1'b0;
        rel_table = '0;
        rel_slot = 1'b0;
    end

    // Between the pair
    logic                         tbl_cmd_valid;
    logic [`LG_TC_W-1:0]          tbl_cmd_op;
    logic [`LG_TABLE_W-1:0]       tbl_cmd_table;
    logic [`LG_TD_W-1:0]          tbl_cmd_desc;
    logic [`LG_ROW_W-1:0]         tbl_cmd_first;
    logic [`LG_ROWS_W-1:0]        tbl_cmd_count;
    logic                         tbl_cmd_done;
    logic [`LG_TR_W-1:0]          tbl_cmd_result;
    logic [NT-1:0]                tbl_live;
    logic [2*NT-1:0]              tbl_defined;
    logic [2*NT*`LG_REFCNT_W-1:0] tbl_refcnt;
    logic [2*NT*`LG_GEN_W-1:0]    tbl_gens;
    logic [NT-1:0]                tbl_retiring;
    logic                         tbl_wr_valid;
    logic [`LG_TABLE_W-1:0]       tbl_wr_table;
    logic                         tbl_wr_slot;
    logic [`LG_TD_W-1:0]          tbl_wr_desc;
    logic                         tbl_flip_valid;
    logic [`LG_TABLE_W-1:0]       tbl_flip_table;
    logic                         retire_valid;
    logic [`LG_TABLE_W-1:0]       retire_table;

    // Abort, invalidation and hazards
    logic                         abort_req_valid;
    logic [`LG_QUEUE_W-1:0]       abort_req_queue;
    logic                         abort_done_valid;
    logic [`LG_QUEUE_W-1:0]       abort_done_queue;
    logic                         abort_valid;
    logic [`LG_NUM_QUEUES-1:0]    abort_mask;
    logic [`LG_NUM_QUEUES-1:0]    abort_active;
    logic [NQ-1:0]                busy [8];
    logic                         inv_valid;
    logic [`LG_TABLE_W-1:0]       inv_table;
    logic [1:0]                   inv_slot_mask;
    logic                         cinv_valid;
    logic                         cinv_ready;
    logic [`LG_TABLE_W-1:0]       cinv_table;
    logic [1:0]                   cinv_slot_mask;
    logic [`LG_ROW_W-1:0]         cinv_first;
    logic [`LG_ROWS_W-1:0]        cinv_count;
    logic                         cinv_done;
    logic [`LG_NUM_USLOTS-1:0]    haz_valid;
    logic [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key;
    logic                         haz_take_valid;
    logic [`LG_USLOT_W-1:0]       haz_take_slot;
    logic [`LG_KEY_W-1:0]         haz_take_key;
    logic [`LG_NUM_USLOTS-1:0]    haz_write_ok;
    logic                         haz_release_valid;
    logic [`LG_USLOT_W-1:0]       haz_release_slot;

    lg_regs u_regs (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_axil_awvalid  (awvalid),
        .s_axil_awready  (awready),
        .s_axil_awaddr   (awaddr),
        .s_axil_awprot   (awprot),
        .s_axil_wvalid   (wvalid),
        .s_axil_wready   (wready),
        .s_axil_wdata    (wdata),
        .s_axil_wstrb    (wstrb),
        .s_axil_bvalid   (bvalid),
        .s_axil_bready   (bready),
        .s_axil_bresp    (bresp),
        .s_axil_arvalid  (arvalid),
        .s_axil_arready  (arready),
        .s_axil_araddr   (araddr),
        .s_axil_arprot   (arprot),
        .s_axil_rvalid   (rvalid),
        .s_axil_rready   (rready),
        .s_axil_rdata    (rdata),
        .s_axil_rresp    (rresp),
        .irq             (irq),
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
        .adm_valid       (adm_valid),
        .adm_table       (adm_table),
        .adm_slot        (adm_slot),
        .adm_defined     (adm_defined),
        .adm_desc        (adm_desc),
        .rel_valid       (rel_valid),
        .rel_table       (rel_table),
        .rel_slot        (rel_slot),
        .tbl_cmd_valid   (tbl_cmd_valid),
        .tbl_cmd_op      (tbl_cmd_op),
        .tbl_cmd_table   (tbl_cmd_table),
        .tbl_cmd_desc    (tbl_cmd_desc),
        .tbl_cmd_first   (tbl_cmd_first),
        .tbl_cmd_count   (tbl_cmd_count),
        .tbl_cmd_done    (tbl_cmd_done),
        .tbl_cmd_result  (tbl_cmd_result),
        .tbl_live        (tbl_live),
        .tbl_defined     (tbl_defined),
        .tbl_refcnt      (tbl_refcnt),
        .tbl_gens        (tbl_gens),
        .tbl_retiring    (tbl_retiring),
        .tbl_wr_valid    (tbl_wr_valid),
        .tbl_wr_table    (tbl_wr_table),
        .tbl_wr_slot     (tbl_wr_slot),
        .tbl_wr_desc     (tbl_wr_desc),
        .tbl_flip_valid  (tbl_flip_valid),
        .tbl_flip_table  (tbl_flip_table),
        .retire_valid    (retire_valid),
        .retire_table    (retire_table),
        .abort_done_valid(abort_done_valid),
        .upd_present     (upd_present),
        .trk_init_done   (trk_init_done),
        .fetch_init_done (fetch_init_done)
    );

    lg_reconf u_reconf (
        .clk              (clk),
        .rst_n            (rst_n),
        .tbl_cmd_valid    (tbl_cmd_valid),
        .tbl_cmd_op       (tbl_cmd_op),
        .tbl_cmd_table    (tbl_cmd_table),
        .tbl_cmd_desc     (tbl_cmd_desc),
        .tbl_cmd_first    (tbl_cmd_first),
        .tbl_cmd_count    (tbl_cmd_count),
        .tbl_cmd_done     (tbl_cmd_done),
        .tbl_cmd_result   (tbl_cmd_result),
        .tbl_live         (tbl_live),
        .tbl_defined      (tbl_defined),
        .tbl_refcnt       (tbl_refcnt),
        .tbl_gens         (tbl_gens),
        .tbl_retiring     (tbl_retiring),
        .tbl_wr_valid     (tbl_wr_valid),
        .tbl_wr_table     (tbl_wr_table),
        .tbl_wr_slot      (tbl_wr_slot),
        .tbl_wr_desc      (tbl_wr_desc),
        .tbl_flip_valid   (tbl_flip_valid),
        .tbl_flip_table   (tbl_flip_table),
        .retire_valid     (retire_valid),
        .retire_table     (retire_table),
        .abort_req_valid  (abort_req_valid),
        .abort_req_queue  (abort_req_queue),
        .abort_done_valid (abort_done_valid),
        .abort_done_queue (abort_done_queue),
        .abort_valid      (abort_valid),
        .abort_mask       (abort_mask),
        .abort_active     (abort_active),
        .track_q_busy     (busy[0]),
        .fetch_q_busy     (busy[1]),
        .index_q_busy     (busy[2]),
        .assemble_q_busy  (busy[3]),
        .reduce_q_busy    (busy[4]),
        .output_q_busy    (busy[5]),
        .update_q_busy    (busy[6]),
        .queue_q_busy     (busy[7]),
        .inv_valid        (inv_valid),
        .inv_table        (inv_table),
        .inv_slot_mask    (inv_slot_mask),
        .cinv_valid       (cinv_valid),
        .cinv_ready       (cinv_ready),
        .cinv_table       (cinv_table),
        .cinv_slot_mask   (cinv_slot_mask),
        .cinv_first       (cinv_first),
        .cinv_count       (cinv_count),
        .cinv_done        (cinv_done),
        .haz_valid        (haz_valid),
        .haz_key          (haz_key),
        .haz_take_valid   (haz_take_valid),
        .haz_take_slot    (haz_take_slot),
        .haz_take_key     (haz_take_key),
        .haz_write_ok     (haz_write_ok),
        .haz_release_valid(haz_release_valid),
        .haz_release_slot (haz_release_slot)
    );

    bind lg_regs lg_regs_chk u_chk (.*);
    bind lg_reconf lg_reconf_chk u_chk (.*);

    // ------------------------------------------------------------------
    // Bookkeeping

    int    passed = 0;
    int    failed = 0;
    int    checks = 0;
    bit    case_ok;
    string case_name;

    task automatic begin_case(input string name);
        case_name = name;
        case_ok   = 1'b1;
    endtask

    task automatic end_case();
        if (case_ok) begin
            passed++;
            $display("PASS %s", case_name);
        end else begin
            failed++;
            $display("FAIL %s", case_name);
        end
    endtask

    function automatic void check(input bit cond, input string what);
        checks++;
        if (!cond) begin
            case_ok = 1'b0;
            $display("  error in %s at %0t: %s", case_name, $time, what);
        end
    endfunction

    // ------------------------------------------------------------------
    // Back-pressure and channel delays

    int    ready_pct = 100;   // chance per cycle that BREADY and RREADY are high
    int    delay_max = 0;     // largest wait before AW, W or AR is offered
`ifndef TB_NO_CACHE
    int    cache_ready_pct = 100;
    int    cache_delay_max = 0;
`endif

    bit    bready_hold = 1'b0;

    always @(posedge clk) begin
        bready <= !bready_hold && ($urandom_range(99) < ready_pct);
        rready <= ($urandom_range(99) < ready_pct);
    end

    function automatic int pick_delay();
        if (delay_max == 0) begin
            return 0;
        end
        return $urandom_range(delay_max);
    endfunction

    // ------------------------------------------------------------------
    // AXI4-Lite host

    // A response that has not come 20,000 cycles after its request has been
    // accepted ends the run, so that a lost write or read fails quickly
    task automatic wait_b_or_r(input bit write);
        int waited;
        waited = 0;
        while (write ? !(bvalid && bready) : !(rvalid && rready)) begin
            @(posedge clk);
            waited++;
            if (waited == 20000 && rst_n) begin
                $display("FAIL no %s response within 20000 cycles", write ? "B" : "R");
                $display("%0d passed, %0d failed", passed, failed + 1);
                $fatal(1, "regs unit test hung");
            end
        end
    endtask

    task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [1:0] resp);
        fork
            begin
                repeat (pick_delay()) @(posedge clk);
                awvalid <= 1'b1;
                awaddr  <= addr;
                awprot  <= 3'($urandom);
                do @(posedge clk); while (!awready);
                awvalid <= 1'b0;
                awaddr  <= 16'($urandom);
            end
            begin
                repeat (pick_delay()) @(posedge clk);
                wvalid <= 1'b1;
                wdata  <= data;
                wstrb  <= strb;
                do @(posedge clk); while (!wready);
                wvalid <= 1'b0;
                wdata  <= $urandom;
            end
        join
        wait_b_or_r(1'b1);
        resp = bresp;
        @(posedge clk);
    endtask

    task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                             output logic [1:0] resp);
        repeat (pick_delay()) @(posedge clk);
        arvalid <= 1'b1;
        araddr  <= addr;
        arprot  <= 3'($urandom);
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
        araddr  <= 16'($urandom);
        wait_b_or_r(1'b0);
        data = rdata;
        resp = rresp;
        @(posedge clk);
    endtask

    // Write or read with an expected response
    task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                      input logic [1:0] expect_resp = OKAY);
        logic [1:0] resp;
        axil_write(addr, data, 4'hF, resp);
        check(resp == expect_resp,
              $sformatf("write 0x%04h=0x%08h resp %0d, expected %0d", addr, data, resp,
                        expect_resp));
    endtask

    task automatic rd(input logic [15:0] addr, output logic [31:0] data);
        logic [1:0] resp;
        axil_read(addr, data, resp);
        check(resp == OKAY, $sformatf("read 0x%04h resp %0d", addr, resp));
    endtask

    task automatic rd_expect(input logic [15:0] addr, input logic [31:0] value,
                             input logic [1:0] expect_resp = OKAY);
        logic [31:0] data;
        logic [1:0]  resp;
        axil_read(addr, data, resp);
        check(resp == expect_resp,
              $sformatf("read 0x%04h resp %0d, expected %0d", addr, resp, expect_resp));
        check(data == value,
              $sformatf("read 0x%04h = 0x%08h, expected 0x%08h", addr, data, value));
    endtask

    function automatic logic [15:0] qreg(input int queue, input logic [15:0] offset);
        return 16'(`LG_REG_QUEUE_BASE + queue * `LG_REG_QUEUE_STRIDE) + offset;
    endfunction

    // ------------------------------------------------------------------
    // Queue, cache and abort peers

    logic [`LG_QS_W-1:0] state_of [NQ];

    always_comb begin
        for (int q = 0; q < NQ; q++) begin
            q_state[q*`LG_QS_W+:`LG_QS_W] = state_of[q];
        end
    end

    typedef struct {
        int queue;
        int op;
    } qcmd_t;

    qcmd_t qcmd_log[$];
    int    sq_reset_log[$];
    int    cq_reset_log[$];

    always @(posedge clk) begin
        if (rst_n) begin
            if (q_cmd_valid) begin
                qcmd_log.push_back('{int'(q_cmd_queue), int'(q_cmd_op)});
            end
            for (int q = 0; q < NQ; q++) begin
                if (q_sq_reset[q]) sq_reset_log.push_back(q);
                if (q_cq_reset[q]) cq_reset_log.push_back(q);
            end
        end
    end

    typedef struct {
        int          table_id;
        logic [1:0]  mask;
        logic [31:0] first;
        logic [32:0] count;
    } inv_t;

    inv_t inv_log[$];
    inv_t cinv_log[$];

    // Cache peer: random acceptance, done after a random delay. A build
    // without the cache answers as lg_top does, done with the request.
`ifdef TB_NO_CACHE
    assign cinv_ready = 1'b1;
    assign cinv_done  = cinv_valid;
`else
    logic cache_accept;
    int   cache_next_delay;
    int   cache_done_wait;

    initial begin
        cache_next_delay = 0;
        cache_done_wait = -1;
    end

    logic cache_done_now;
    always @(posedge clk) begin
        cache_accept <= ($urandom_range(99) < cache_ready_pct);
        if (!(cinv_valid && cinv_ready)) begin
            cache_next_delay <= (cache_delay_max == 0) ? 0 : $urandom_range(cache_delay_max);
        end
    end
    assign cinv_ready = cache_accept;
    assign cinv_done  = cache_done_now;
    always @(posedge clk) begin
        if (!rst_n) begin
            cache_done_wait <= -1;
        end else if (cinv_valid && cinv_ready) begin
            cache_done_wait <= (cache_next_delay == 0) ? -1 : cache_next_delay - 1;
        end else if (cache_done_wait >= 0) begin
            cache_done_wait <= cache_done_wait - 1;
        end
    end
    // A zero delay gives done in the accepting cycle, as a build without the
    // cache does
    assign cache_done_now = (cinv_valid && cinv_ready && cache_next_delay == 0) ||
        (cache_done_wait == 0);
`endif

    always @(posedge clk) begin
        if (rst_n) begin
            if (inv_valid) begin
                inv_log.push_back('{int'(inv_table), inv_slot_mask, 32'd0, 33'd0});
            end
            if (cinv_valid && cinv_ready) begin
                cinv_log.push_back('{int'(cinv_table), cinv_slot_mask, cinv_first, cinv_count});
            end
        end
    end

    int abort_bcast_log[$];
    int abort_done_log[$];
    longint abort_done_time[$];
    longint cycle;

    initial cycle = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (rst_n) begin
            if (abort_valid) begin
                for (int q = 0; q < `LG_NUM_QUEUES; q++) begin
                    if (abort_mask[q]) abort_bcast_log.push_back(q);
                end
            end
            if (abort_done_valid) begin
                abort_done_log.push_back(int'(abort_done_queue));
                abort_done_time.push_back(cycle);
            end
        end
    end

    // ------------------------------------------------------------------
    // Table descriptor model

    typedef struct {
        logic [63:0] base;
        logic [32:0] rows;
        logic [10:0] dim;
        logic [2:0]  fmt;
        logic        cache;
        logic [31:0] stride;
        logic [15:0] gen;
    } tdesc_t;

    function automatic logic [`LG_TD_W-1:0] pack_desc(input tdesc_t d);
        logic [`LG_TD_W-1:0] v;
        v = '0;
        v[`LG_TD_BASE+:64]   = d.base;
        v[`LG_TD_ROWS+:33]   = d.rows;
        v[`LG_TD_DIM+:11]    = d.dim;
        v[`LG_TD_FMT+:3]     = d.fmt;
        v[`LG_TD_STRIDE+:32] = d.stride;
        v[`LG_TD_CACHE]      = d.cache;
        v[`LG_TD_GEN+:16]    = d.gen;
        return v;
    endfunction

    // Table descriptor rules
    function automatic int row_size(input tdesc_t d);
        int dim;
        dim = int'(d.dim);
        case (d.fmt)
            0: return 4 * dim;
            1, 2: return 2 * dim;
            3: return dim;
            4: return 8 + dim;
            5: return 8 + dim / 2;
            default: return 0;
        endcase
    endfunction

    function automatic int align_of(input tdesc_t d);
        case (d.fmt)
            1, 2: return 2;
            3: return 1;
            default: return 4;
        endcase
    endfunction

    function automatic bit desc_valid(input tdesc_t d);
        longint rows;
        rows = longint'(d.rows);
        if (rows < 1 || rows > (64'd1 << 32)) return 0;
        if (d.dim < 4 || d.dim > 1024 || (d.dim % 4) != 0) return 0;
        if (d.fmt > 5) return 0;
        if (longint'(d.stride) < longint'(row_size(d))) return 0;
        if ((d.base % 64'(align_of(d))) != 0) return 0;
        if ((d.stride % align_of(d)) != 0) return 0;
        return 1;
    endfunction

    function automatic tdesc_t good_desc(input logic [`LG_FMT_W-1:0] fmt, input int gen);
        tdesc_t d;
        d.fmt    = fmt;
        d.dim    = 11'(4 * $urandom_range(1, 256));
        d.rows   = 33'($urandom_range(1, 32'h7FFF_FFFF));
        d.cache  = 1'($urandom);
        d.gen    = 16'(gen);
        d.base   = {32'($urandom), 32'($urandom)};
        d.base   = d.base - (d.base % 64'(align_of(d)));
        d.stride = 32'(row_size(d) + align_of(d) - 1);
        d.stride = d.stride - (d.stride % align_of(d)) + 32'(align_of(d) * $urandom_range(0, 64));
        return d;
    endfunction

    task automatic stage(input tdesc_t d);
        wr(`LG_REG_TBL_BASE_LO, d.base[31:0]);
        wr(`LG_REG_TBL_BASE_HI, d.base[63:32]);
        wr(`LG_REG_TBL_ROWS_LO, d.rows[31:0]);
        wr(`LG_REG_TBL_ROWS_HI, {31'd0, d.rows[32]});
        wr(`LG_REG_TBL_DIM, {21'd0, d.dim});
        wr(`LG_REG_TBL_FMT, {23'd0, d.cache, 5'd0, d.fmt});
        wr(`LG_REG_TBL_STRIDE, d.stride);
        wr(`LG_REG_TBL_GEN, {16'd0, d.gen});
    endtask

    // Runs one table command to its end and returns the result
    task automatic table_cmd(input logic [`LG_TC_W-1:0] op, input int table_id, output int result);
        logic [31:0] stat;
        int          polls;
        wr(`LG_REG_TBL_CMD, {22'd0, op, 8'd0} | 32'(table_id));
        polls = 0;
        do begin
            rd(`LG_REG_TBL_CMD_STAT, stat);
            polls++;
        end while (stat[0] && polls < 2000);
        check(!stat[0], "table command never finished");
        check(stat[13:8] == 6'(table_id), $sformatf("TBL_CMD_STAT table %0d, expected %0d",
                                                    stat[13:8], table_id));
        result = int'(stat[7:4]);
    endtask

    task automatic table_cmd_expect(input logic [`LG_TC_W-1:0] op, input int table_id,
                                   input logic [`LG_TR_W-1:0] expect_result);
        int result;
        table_cmd(op, table_id, result);
        check(result == int'(expect_result),
              $sformatf("table %0d command %0d result %0d, expected %0d", table_id, op, result,
                        expect_result));
    endtask

    task automatic define_table(input int table_id, input tdesc_t d,
                               input logic [`LG_TR_W-1:0] expect_result);
        stage(d);
        table_cmd_expect(`LG_TC_DEFINE, table_id, expect_result);
    endtask

    task automatic activate_table(input int table_id, input int gen,
                                 input logic [`LG_TR_W-1:0] expect_result);
        wr(`LG_REG_TBL_GEN, 32'(gen));
        table_cmd_expect(`LG_TC_ACTIVATE, table_id, expect_result);
    endtask

    task automatic read_info(input int table_id, output logic [31:0] info,
                             output logic [31:0] refcnt, output logic [31:0] gens);
        wr(`LG_REG_TBL_SEL, 32'(table_id));
        rd(`LG_REG_TBL_INFO, info);
        rd(`LG_REG_TBL_REFCNT, refcnt);
        rd(`LG_REG_TBL_GENS, gens);
    endtask

    // Admission and release, one cycle each
    task automatic admit(input int table_id, output logic slot, output logic defined,
                         output logic [`LG_TD_W-1:0] desc);
        adm_valid <= 1'b1;
        adm_table <= 6'(table_id);
        @(posedge clk);
        slot      = adm_slot;
        defined   = adm_defined;
        adm_valid <= 1'b0;
        adm_table <= 6'($urandom);
        @(posedge clk);
        desc = adm_desc;
    endtask

    // Releases go through one driver process, one per cycle, so that two
    // calls in a row never assign rel_valid twice in one time step
    typedef struct {
        int   table_id;
        logic slot;
    } rel_t;

    rel_t rel_queue[$];

    always @(posedge clk) begin
        if (rel_queue.size() != 0) begin
            rel_valid <= 1'b1;
            rel_table <= 6'(rel_queue[0].table_id);
            rel_slot  <= rel_queue[0].slot;
            void'(rel_queue.pop_front());
        end else begin
            rel_valid <= 1'b0;
        end
    end

    task automatic release_job(input int table_id, input logic slot);
        rel_queue.push_back('{table_id, slot});
        while (rel_queue.size() != 0) @(posedge clk);
        @(posedge clk);
    endtask

    task automatic clear_irq();
        wr(`LG_REG_IRQ_STATUS, 32'hFFFF_FFFF);
        wr(`LG_REG_RETIRED_LO, 32'hFFFF_FFFF);
        wr(`LG_REG_RETIRED_HI, 32'hFFFF_FFFF);
    endtask

    // ------------------------------------------------------------------
    // Reset and idle values of the inputs

    task automatic drive_idle();
        awvalid           <= 1'b0;
        awaddr            <= '0;
        awprot            <= '0;
        wvalid            <= 1'b0;
        wdata             <= '0;
        wstrb             <= '0;
        arvalid           <= 1'b0;
        araddr            <= '0;
        arprot            <= '0;
        q_sq_head         <= '0;
        q_cq_tail         <= '0;
        q_err_cause       <= '0;
        q_quiet           <= '0;
        q_job_busy        <= '0;
        q_comp_pulse      <= '0;
        q_err_pulse       <= 1'b0;
        adm_valid         <= 1'b0;
        adm_table         <= '0;
        rel_queue.delete();
        abort_req_valid   <= 1'b0;
        abort_req_queue   <= '0;
        haz_take_valid    <= 1'b0;
        haz_take_slot     <= '0;
        haz_take_key      <= '0;
        haz_write_ok      <= '0;
        haz_release_valid <= 1'b0;
        haz_release_slot  <= '0;
        for (int k = 0; k < 8; k++) busy[k] <= '0;
        for (int q = 0; q < NQ; q++) state_of[q] <= `LG_QS_IDLE;
    endtask

    task automatic apply_reset(input int cycles);
        rst_n <= 1'b0;
        drive_idle();
        repeat (cycles) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        qcmd_log.delete();
        sq_reset_log.delete();
        cq_reset_log.delete();
        inv_log.delete();
        cinv_log.delete();
        abort_bcast_log.delete();
        abort_done_log.delete();
        abort_done_time.delete();
    endtask

    `include "tb_regs_cases.svh"

    initial begin
        int seed;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        upd_present     = 1'b1;
        trk_init_done   = 1'b1;
        fetch_init_done = 1'b1;
        bready          = 1'b1;
        rready          = 1'b1;
        drive_idle();
        run_all();
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) begin
            $fatal(1, "regs unit test failed");
        end
        $finish;
    end

    initial begin
        #50ms;
        $display("timeout");
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "regs unit test timed out");
    end

endmodule
