`include "lg_defines.vh"

// lg_reduce testbench: plays a chunk stream and checks every bag's readout
module tb_reduce;

    localparam int LANES = `LG_NUM_LANES;
    localparam int KEYS = `LG_NUM_LANES * `LG_NUM_GROUPS * 2;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    // Stimulus
    logic                                 abort_valid = 1'b0;
    logic [           `LG_NUM_QUEUES-1:0] abort_mask = '0;
    logic                                 jctx_valid = 1'b0;
    logic [                `LG_JOB_W-1:0] jctx_job = '0;
    logic [                 `LG_XR_W-1:0] jctx_info = '0;
    logic [             `LG_NUM_JOBS-1:0] job_valid = '0;
    logic                                 job_retire = 1'b0;
    logic                                 frm_valid = 1'b0;
    logic [               `LG_LANE_W-1:0] frm_lane = '0;
    logic [                `LG_JOB_W-1:0] frm_job = '0;
    logic [                `LG_BAG_W-1:0] frm_bag = '0;
    logic                                 cv_valid = 1'b0;
    logic [               `LG_LANE_W-1:0] cv_lane = '0;
    logic [                `LG_JOB_W-1:0] cv_job = '0;
    logic                                 cv_update = 1'b0;
    logic [              `LG_USLOT_W-1:0] cv_uslot = '0;
    logic [              `LG_GROUP_W-1:0] cv_group = '0;
    logic [                `LG_LANES-1:0] cv_mask = '0;
    logic                                 cv_first = 1'b0;
    logic                                 cv_last = 1'b0;
    logic [          `LG_LANE_DATA_W-1:0] cv_data = '0;
    logic [                         31:0] cv_weight = '0;
    logic                                 cv_end = 1'b0;
    logic [             `LG_BAGLEN_W-1:0] cv_count = '0;
    logic [                 `LG_EC_W-1:0] cv_cause = '0;
    logic [                          1:0] cv_resp = '0;
    logic [                `LG_POS_W-1:0] cv_pos = '0;
    logic                                 ro_req_valid = 1'b0;
    logic [               `LG_LANE_W-1:0] ro_req_lane = '0;
    logic                                 ro_req_discard = 1'b0;
    logic                                 ro_ready = 1'b0;

    // Responses
    wire  [           `LG_NUM_QUEUES-1:0] reduce_q_busy;
    wire                                  cv_ready_reduce;
    wire  [                     KEYS-1:0] acc_busy;
    wire  [            `LG_NUM_LANES-1:0] lane_done;
    wire  [   `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause;
    wire  [          `LG_NUM_LANES*2-1:0] lane_resp;
    wire  [  `LG_NUM_LANES*`LG_POS_W-1:0] lane_pos;
    wire                                  ro_req_ready;
    wire                                  ro_valid;
    wire  [               `LG_LANE_W-1:0] ro_lane;
    wire  [              `LG_GROUP_W-1:0] ro_group;
    wire  [          `LG_LANE_DATA_W-1:0] ro_data;
    wire  [                `LG_LANES-1:0] ro_mask;
    wire                                  ro_last;

    lg_reduce u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .reduce_q_busy  (reduce_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_info),
        .job_valid      (job_valid),
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bag        (frm_bag),
        .cv_valid       (cv_valid),
        .cv_lane        (cv_lane),
        .cv_job         (cv_job),
        .cv_update      (cv_update),
        .cv_uslot       (cv_uslot),
        .cv_group       (cv_group),
        .cv_mask        (cv_mask),
        .cv_first       (cv_first),
        .cv_last        (cv_last),
        .cv_data        (cv_data),
        .cv_weight      (cv_weight),
        .cv_end         (cv_end),
        .cv_count       (cv_count),
        .cv_cause       (cv_cause),
        .cv_resp        (cv_resp),
        .cv_pos         (cv_pos),
        .cv_ready_reduce(cv_ready_reduce),
        .acc_busy       (acc_busy),
        .lane_done      (lane_done),
        .lane_cause     (lane_cause),
        .lane_resp      (lane_resp),
        .lane_pos       (lane_pos),
        .ro_req_valid   (ro_req_valid),
        .ro_req_ready   (ro_req_ready),
        .ro_req_lane    (ro_req_lane),
        .ro_req_discard (ro_req_discard),
        .ro_valid       (ro_valid),
        .ro_ready       (ro_ready),
        .ro_lane        (ro_lane),
        .ro_group       (ro_group),
        .ro_data        (ro_data),
        .ro_mask        (ro_mask),
        .ro_last        (ro_last)
    );

    // Expected results by bag, and groups by (bag, group)
    int             exp_cause    [longint];
    int             exp_resp     [longint];
    longint         exp_pos      [longint];
    int             exp_groups   [longint];
    logic [63:0]    exp_gmask    [longint];
    logic [2047:0]  exp_gdata    [longint];
    bit             bag_checked  [longint];
    bit             abandoned    [longint];
    bit             in_reset = 1'b0;
    int             bag_pool     [longint];
    int             bag_count    [longint];
    int             recip_starts [longint];

    longint         lane_bag     [LANES];
    bit             lane_busy    [LANES];
    bit             lane_taken   [LANES];
    int             lane_queue   [LANES];
    int             errors = 0;
    int             bags_checked = 0;
    int             ro_ready_pct = 70;
    longint         cycle = 0;
    longint         last_progress = 0;
    bit             aborted = 1'b0;
    string          name;

    task automatic fail(input string text);
        if (errors < 20) begin
            $display("ERROR [%0d]: %s", cycle, text);
        end
        errors++;
    endtask

    always @(posedge clk) begin
        cycle <= cycle + 1;
    end

    // Expected file
    task automatic load_expected(input string path);
        int     fd;
        int     code;
        byte    op;
        longint bag;
        longint key;
        int     cause, resp, group;
        longint pos;
        logic [63:0] mask;
        logic [31:0] word;
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "cannot open %s", path);
        forever begin
            code = $fscanf(fd, " %c", op);
            if (code != 1 || op == "Q") break;
            if (op == "B") begin
                code = $fscanf(fd, "%d %d %d %d", bag, cause, resp, pos);
                exp_cause[bag]  = cause;
                exp_resp[bag]   = resp;
                exp_pos[bag]    = pos;
                exp_groups[bag] = 0;
            end else if (op == "G") begin
                code = $fscanf(fd, "%d %h", group, mask);
                key = bag * 64 + group;
                exp_gmask[key] = mask;
                exp_gdata[key] = '0;
                for (int i = 0; i < 64; i++) begin
                    code = $fscanf(fd, "%h", word);
                    exp_gdata[key][i*32+:32] = word;
                end
                exp_groups[bag]++;
            end
        end
        $fclose(fd);
    endtask

    // Rate window
    bit     measuring = 1'b0;
    longint rate_first = -1;
    longint rate_last = 0;
    longint rate_chunks = 0;

    always @(posedge clk) begin
        if (rst_n && measuring && cv_valid && !cv_update && cv_ready_reduce && !cv_end) begin
            if (rate_first < 0) rate_first = cycle;
            rate_last = cycle;
            rate_chunks++;
        end
    end

    // Keys taken in the last three cycles must show in acc_busy
    logic [KEYS-1:0] taken_keys[3];

    always @(posedge clk) begin
        logic [KEYS-1:0] now_keys;
        logic [KEYS-1:0] expect_busy;
        now_keys = '0;
        if (rst_n && cv_valid && !cv_update && cv_ready_reduce && !cv_end && lane_busy[cv_lane]) begin
            if (|cv_mask[31:0]) now_keys[(cv_lane * 16 + cv_group) * 2] = 1'b1;
            if (|cv_mask[63:32]) now_keys[(cv_lane * 16 + cv_group) * 2 + 1] = 1'b1;
        end
        expect_busy = taken_keys[0] | taken_keys[1] | taken_keys[2];
        if (rst_n && !aborted && !in_reset && acc_busy !== expect_busy) begin
            fail($sformatf("acc_busy %h expected %h", acc_busy, expect_busy));
        end
        taken_keys[2] <= rst_n ? taken_keys[1] : '0;
        taken_keys[1] <= rst_n ? taken_keys[0] : '0;
        taken_keys[0] <= rst_n ? now_keys : '0;
    end

    // A bag needs the shared reciprocal unit only to scale a MEAN result, so
    // every start must belong to a lane whose bag has ended, and with its count
    always @(posedge clk) begin
        if (rst_n && !in_reset && u_dut.u_recip.start && !u_dut.u_recip.busy) begin
            int     lane;
            longint bag;
            lane = int'(u_dut.recip_grant_lane);
            bag  = lane_bag[lane];
            if (!lane_busy[lane] || lane_taken[lane] || !bag_count.exists(bag)) begin
                fail($sformatf("reciprocal started for lane %0d without an ended bag", lane));
            end else begin
                if (int'(u_dut.u_recip.in_count) != bag_count[bag]) begin
                    fail($sformatf("bag %0d reciprocal of %0d, count %0d", bag,
                                   u_dut.u_recip.in_count, bag_count[bag]));
                end
                recip_starts[bag] = recip_starts.exists(bag) ? recip_starts[bag] + 1 : 1;
            end
        end
    end

    // One reciprocal for a MEAN result of two or more rows, none for a bag
    // without a result. 1/1 needs no division and may be computed or not.
    task automatic check_recip(input longint bag);
        int  starts;
        bit  mean;
        bit  result;
        starts = recip_starts.exists(bag) ? recip_starts[bag] : 0;
        mean   = bag_pool.exists(bag) && bag_pool[bag] == int'(`LG_POOL_MEAN);
        result = exp_cause[bag] == 0 && bag_count.exists(bag);
        if (mean && result && bag_count[bag] > 1) begin
            if (starts != 1) fail($sformatf("bag %0d had %0d reciprocals, expected 1", bag, starts));
        end else if (mean && result && bag_count[bag] == 1) begin
            if (starts > 1) fail($sformatf("bag %0d had %0d reciprocals, expected 0 or 1", bag, starts));
        end else if (starts != 0) begin
            fail($sformatf("bag %0d had %0d reciprocals, expected none", bag, starts));
        end
    endtask

    // Job slots as lg_queue keeps them. The valid bit rises on the edge that
    // writes the context, and the job table is not reset with this unit.
    int job_pool[`LG_NUM_JOBS];

    always @(posedge clk) begin
        if (job_retire) job_valid[jctx_job] <= 1'b0;
        if (jctx_valid) job_valid[jctx_job] <= 1'b1;
    end

    // The vectors give a slot a new job while bags of the old one may still
    // be open, so the old job completes for one cycle before the new one is
    // admitted. lg_reduce reads the context only at framing.
    task automatic admit(input int job, input int pool, input int dim);
        jctx_job = job[`LG_JOB_W-1:0];
        if (job_valid[job]) begin
            job_retire = 1'b1;
            @(negedge clk);
            job_retire = 1'b0;
        end
        jctx_valid = 1'b1;
        jctx_info  = '0;
        jctx_info[`LG_XR_POOL+:2] = pool[1:0];
        jctx_info[`LG_XR_TBL_DIM+:`LG_DIM_W] = dim[`LG_DIM_W-1:0];
        job_pool[job] = pool;
        @(negedge clk);
        jctx_valid = 1'b0;
    endtask

    // One transfer on cv_*, from one falling edge to the one after acceptance
    task automatic send_cv();
        bit taken;
        cv_valid = 1'b1;
        taken = 1'b0;
        while (!taken) begin
            #1;
            taken = cv_ready_reduce;
            @(negedge clk);
        end
        cv_valid = 1'b0;
        last_progress = cycle;
    endtask

    // Stimulus file
    task automatic play(input string path);
        int     fd;
        int     code;
        byte    op;
        int     lane, job, pool, dim, group, first, gap, count, cause, resp, low, high, queue;
        longint bag;
        longint pos;
        logic [63:0] mask;
        logic [31:0] weight;
        logic [31:0] word;
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "cannot open %s", path);
        forever begin
            code = $fscanf(fd, " %c", op);
            if (code != 1 || op == "Q") break;
            case (op)
                "J": begin
                    code = $fscanf(fd, "%d %d %d", job, pool, dim);
                    admit(job, pool, dim);
                end
                "F": begin
                    code = $fscanf(fd, "%d %d %d", lane, job, bag);
                    while (lane_busy[lane]) @(negedge clk);
                    lane_bag[lane]   = bag;
                    lane_queue[lane] = job >> 1;
                    lane_busy[lane]  = 1'b1;
                    lane_taken[lane] = 1'b0;
                    bag_pool[bag]    = job_pool[job];
                    frm_valid = 1'b1;
                    frm_lane  = lane[`LG_LANE_W-1:0];
                    frm_job   = job[`LG_JOB_W-1:0];
                    frm_bag   = bag[`LG_BAG_W-1:0];
                    @(negedge clk);
                    frm_valid = 1'b0;
                end
                "C": begin
                    code = $fscanf(fd, "%d %d %h %d %h %d", lane, group, mask, first, weight, gap);
                    for (int i = 0; i < 64; i++) begin
                        if (mask[i]) begin
                            code = $fscanf(fd, "%h", word);
                        end else begin
                            word = $urandom;
                        end
                        cv_data[i*32+:32] = word;
                    end
                    repeat (gap) @(negedge clk);
                    cv_lane   = lane[`LG_LANE_W-1:0];
                    cv_job    = 5'($urandom);
                    cv_group  = group[`LG_GROUP_W-1:0];
                    cv_mask   = mask;
                    cv_first  = first[0];
                    cv_last   = 1'($urandom);
                    cv_weight = weight;
                    cv_end    = 1'b0;
                    send_cv();
                end
                "E": begin
                    code = $fscanf(fd, "%d %d %d %d %d %d", lane, count, cause, resp, pos, gap);
                    repeat (gap) @(negedge clk);
                    bag_count[lane_bag[lane]] = count;
                    cv_lane  = lane[`LG_LANE_W-1:0];
                    cv_end   = 1'b1;
                    cv_mask  = '0;
                    cv_count = count[`LG_BAGLEN_W-1:0];
                    cv_cause = cause[`LG_EC_W-1:0];
                    cv_resp  = resp[1:0];
                    cv_pos   = pos[`LG_POS_W-1:0];
                    send_cv();
                    cv_end = 1'b0;
                end
                "A": begin
                    code = $fscanf(fd, "%h", queue);
                    aborted     = 1'b1;
                    abort_valid = 1'b1;
                    abort_mask  = queue[`LG_NUM_QUEUES-1:0];
                    @(negedge clk);
                    abort_valid = 1'b0;
                end
                "R": begin
                    code = $fscanf(fd, "%d", count);
                    in_reset = 1'b1;
                    rst_n    = 1'b0;
                    repeat (count) @(negedge clk);
                    for (int i = 0; i < LANES; i++) begin
                        if (lane_busy[i] && exp_cause.exists(lane_bag[i])) abandoned[lane_bag[i]] = 1'b1;
                        lane_busy[i]  = 1'b0;
                        lane_taken[i] = 1'b0;
                    end
                    rst_n = 1'b1;
                    #1;
                    if (lane_done != '0 || reduce_q_busy != '0 || ro_valid || !ro_req_ready ||
                        !cv_ready_reduce) begin
                        fail("state after reset");
                    end
                    in_reset = 1'b0;
                end
                "L": begin
                    code = $fscanf(fd, "%d", max_latency);
                end
                "M": begin
                    code = $fscanf(fd, "%d %d", low, high);
                    if (low != 0) begin
                        measuring   = 1'b1;
                        rate_first  = -1;
                        rate_chunks = 0;
                        ro_ready_pct = 100;
                        last_progress = cycle;
                        measure_low  = low;
                        measure_high = high;
                    end else begin
                        longint rate;
                        measuring = 1'b0;
                        rate = rate_chunks * 1000 / (rate_last - rate_first + 1);
                        $display("rate: %0d chunks in %0d cycles, %0d per mille",
                                 rate_chunks, rate_last - rate_first + 1, rate);
                        if (rate < measure_low || rate > measure_high) begin
                            fail($sformatf("rate %0d per mille outside %0d to %0d", rate,
                                           measure_low, measure_high));
                        end
                    end
                end
                default: $fatal(1, "bad line %c", op);
            endcase
        end
        $fclose(fd);
    endtask

    int measure_low;
    int measure_high;
    longint max_latency = 0;

    // Readout side, playing lg_output
    initial begin
        int next;
        @(posedge rst_n);
        next = 0;
        forever begin
            @(negedge clk);
            ro_ready = ($urandom_range(99) < ro_ready_pct);
            if (in_reset) continue;
            for (int k = 0; k < LANES; k++) begin
                int lane;
                lane = (next + k) % LANES;
                if (lane_done[lane] && !lane_taken[lane]) begin
                    readout(lane);
                    next = lane + 1;
                    break;
                end
            end
        end
    end

    task automatic readout(input int lane);
        longint bag;
        int     cause, resp, group;
        longint pos;
        bit     taken;
        longint start;
        start = cycle;
        bag   = lane_bag[lane];
        cause = int'(lane_cause[lane*`LG_EC_W+:`LG_EC_W]);
        resp  = int'(lane_resp[lane*2+:2]);
        pos   = longint'(lane_pos[lane*`LG_POS_W+:`LG_POS_W]);
        lane_taken[lane] = 1'b1;
        last_progress = cycle;
        if (!lane_busy[lane]) fail($sformatf("lane %0d done while not framed", lane));
        if (!reduce_q_busy[lane_queue[lane]]) fail($sformatf("queue %0d not busy with lane %0d", lane_queue[lane], lane));
        if (abandoned.exists(bag)) begin
            fail($sformatf("bag %0d finished after a reset", bag));
        end else if (!exp_cause.exists(bag)) begin
            fail($sformatf("bag %0d finished but not expected", bag));
        end else begin
            if (bag_checked.exists(bag)) fail($sformatf("bag %0d finished twice", bag));
            bag_checked[bag] = 1'b1;
            check_recip(bag);
            if (cause != exp_cause[bag] || resp != exp_resp[bag] || pos != exp_pos[bag]) begin
                fail($sformatf("bag %0d cause %0d resp %0d pos %0d expected %0d %0d %0d", bag,
                               cause, resp, pos, exp_cause[bag], exp_resp[bag], exp_pos[bag]));
            end
        end

        // Request
        ro_req_valid   = 1'b1;
        ro_req_lane    = lane[`LG_LANE_W-1:0];
        ro_req_discard = (cause != 0);
        taken = 1'b0;
        while (!taken) begin
            #1;
            taken = ro_req_ready && rst_n;
            @(negedge clk);
            ro_ready = ($urandom_range(99) < ro_ready_pct);
            if (in_reset) begin
                ro_req_valid = 1'b0;
                return;
            end
        end
        ro_req_valid = 1'b0;

        // Groups
        if (cause == 0) begin
            group = 0;
            forever begin
                #1;
                if (ro_valid && ro_ready) begin
                    longint key;
                    key = bag * 64 + group;
                    if (ro_lane != lane[`LG_LANE_W-1:0] || ro_group != group[`LG_GROUP_W-1:0]) begin
                        fail($sformatf("readout lane %0d group %0d expected %0d %0d", ro_lane,
                                       ro_group, lane, group));
                    end
                    if (!exp_gmask.exists(key)) begin
                        fail($sformatf("bag %0d group %0d not expected", bag, group));
                    end else begin
                        if (ro_mask !== exp_gmask[key]) begin
                            fail($sformatf("bag %0d group %0d mask %h expected %h", bag, group,
                                           ro_mask, exp_gmask[key]));
                        end
                        for (int i = 0; i < 64; i++) begin
                            if (exp_gmask[key][i] && ro_data[i*32+:32] !== exp_gdata[key][i*32+:32]) begin
                                fail($sformatf("bag %0d element %0d got %h expected %h", bag,
                                               group * 64 + i, ro_data[i*32+:32],
                                               exp_gdata[key][i*32+:32]));
                            end
                        end
                    end
                    if (ro_last != (group == exp_groups[bag] - 1)) begin
                        fail($sformatf("bag %0d ro_last %0d at group %0d", bag, ro_last, group));
                    end
                    group++;
                    if (ro_last) begin
                        @(negedge clk);
                        break;
                    end
                end
                @(negedge clk);
                ro_ready = ($urandom_range(99) < ro_ready_pct);
                if (in_reset) return;
            end
        end
        if (max_latency > 0 && cycle - start > max_latency) begin
            fail($sformatf("bag %0d readout took %0d cycles", bag, cycle - start));
        end
        bags_checked++;
        last_progress = cycle;
        lane_busy[lane] = 1'b0;
    endtask

    // Run
    initial begin
        string scn_path;
        string exp_path;
        if (!$value$plusargs("name=%s", name)) name = "reduce";
        if (!$value$plusargs("scn=%s", scn_path)) $fatal(1, "no +scn");
        if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "no +exp");
        void'($value$plusargs("ready=%d", ro_ready_pct));
        for (int i = 0; i < LANES; i++) begin
            lane_busy[i]  = 1'b0;
            lane_taken[i] = 1'b0;
        end
        load_expected(exp_path);
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        play(scn_path);
        while (bags_checked + abandoned.num() < exp_cause.num() && cycle - last_progress < 20000) @(negedge clk);
        repeat (20) @(negedge clk);
        foreach (exp_cause[bag]) begin
            if (!bag_checked.exists(bag) && !abandoned.exists(bag)) fail($sformatf("bag %0d never finished", bag));
        end
        for (int i = 0; i < LANES; i++) begin
            if (lane_busy[i]) fail($sformatf("lane %0d still busy", i));
        end
        if (reduce_q_busy != '0) fail($sformatf("queues still busy %h", reduce_q_busy));
        if (errors == 0) begin
            $display("PASS %s: %0d bags checked", name, bags_checked);
            $finish;
        end else begin
            $display("FAIL %s: %0d errors, %0d bags checked", name, errors, bags_checked);
            $fatal(1);
        end
    end

    // Watchdog
    always @(posedge clk) begin
        if (rst_n && cycle - last_progress > 100000) begin
            $display("FAIL %s: no progress for 100000 cycles", name);
            $fatal(1);
        end
    end

endmodule
