// Directed and random cases for the lg_index testbench

function automatic int pick_value(int low, int high);
    return $urandom_range(low, high);
endfunction

// Takes the grants of one job out of the grant queue
task automatic drop_grants(int j);
    grant_t keep[$];
    foreach (grant_q[i]) begin
        if (grant_q[i].job != j) begin
            keep.push_back(grant_q[i]);
        end
    end
    grant_q = keep;
endtask

task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
endtask

// A job of count bags with lengths lo..hi and indices uniform over the table
task automatic simple_job(int j, bit idx64, logic [1:0] pool, logic [1:0] oob, int count, int lo, int hi,
                         longint unsigned rows);
    int     lens[$];
    longint vals[$];
    new_job(j, idx64, pool, oob, 64'h8000_0000_0000_0000, rows);
    for (int b = 0; b < count; b++) begin
        lens.push_back($urandom_range(lo, hi));
        random_valid(vals, lens[b], rows);
    end
    build_bags(j, lens, vals);
endtask

task automatic test_basic();
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 40, 0, 40, 100000);
    grant_bags(0, 0, 40);
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 40) begin
        fail($sformatf("%0d of 40 bags ended", count_state(BAG_ENDED)));
    end
endtask

// Empty, all-pad and one-row-then-pads bags, each pool mode
task automatic test_edge_bags();
    for (int pool = 0; pool < 4; pool++) begin
        int              j = 2 * pool;
        int              lens                                                    [$];
        longint          vals                                                    [$];
        longint unsigned pad = (pool % 2 == 0) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'd7;
        new_job(j, pool[0], 2'(pool), `LG_OOB_ERROR, pad, 1000);
        // empty
        lens.push_back(0);
        // all pad
        lens.push_back(50);
        for (int i = 0; i < 50; i++) begin
            vals.push_back(longint'(pad));
        end
        // one row then 99 pads
        lens.push_back(100);
        vals.push_back(123);
        for (int i = 0; i < 99; i++) begin
            vals.push_back(longint'(pad));
        end
        // 99 pads then one row
        lens.push_back(100);
        for (int i = 0; i < 99; i++) begin
            vals.push_back(longint'(pad));
        end
        vals.push_back(999);
        // empty again at the end
        lens.push_back(0);
        build_bags(j, lens, vals);
        grant_bags(j, 0, 5);
    end
    wait_settled(100000);
    if (count_state(BAG_ENDED) != 20) begin
        fail($sformatf("%0d of 20 bags ended", count_state(BAG_ENDED)));
    end
endtask

// Longest legal bag, one index too many, and an out-of-bounds last index
task automatic test_long_bags();
    int              lens           [$];
    longint          vals           [$];
    longint unsigned rows = 1 << 20;
    p_lk_ready = 95;
    p_retire   = 90;
    new_job(0, 1'b1, `LG_POOL_SUM, `LG_OOB_ERROR, 64'h8000_0000_0000_0000, rows);
    lens.push_back(65535);
    random_valid(vals, 65535, rows);
    lens.push_back(65536);
    random_valid(vals, 65536, rows);
    lens.push_back(65535);
    random_valid(vals, 65534, rows);
    vals.push_back(longint'(rows));
    lens.push_back(3);
    random_valid(vals, 3, rows);
    build_bags(0, lens, vals);
    grant_bags(0, 0, 4);
    wait_settled(1000000);
    if (count_state(BAG_ENDED) != 4) begin
        fail($sformatf("%0d of 4 bags ended", count_state(BAG_ENDED)));
    end
endtask

// 32- and 64-bit indices with negative values and a pad that only matches sign extended
task automatic test_idx_width();
    for (int k = 0; k < 4; k++) begin
        int              lens                                                           [$];
        longint          vals                                                           [$];
        bit              idx64 = k[0];
        longint unsigned pad = k[1] ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
        new_job(2 * k, idx64, `LG_POOL_WSUM, `LG_OOB_CLAMP, pad, 5000);
        for (int b = 0; b < 12; b++) begin
            lens.push_back($urandom_range(0, 60));
            for (int i = 0; i < lens[b]; i++) begin
                case (pick_value(
                    0, 5
                ))
                    0: vals.push_back(-1);
                    1: vals.push_back(-longint'($urandom_range(2, 100000)));
                    2: vals.push_back(longint'(64'h0000_0000_FFFF_FFFF));
                    3: vals.push_back(longint'($urandom_range(5000, 9000)));
                    default: vals.push_back(longint'($urandom_range(0, 4999)));
                endcase
            end
        end
        build_bags(2 * k, lens, vals);
        grant_bags(2 * k, 0, 12);
    end
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 48) begin
        fail($sformatf("%0d of 48 bags ended", count_state(BAG_ENDED)));
    end
endtask

task automatic test_oob_modes(logic [1:0] oob);
    for (int k = 0; k < 2; k++) begin
        int              lens                                         [$];
        longint          vals                                         [$];
        longint unsigned rows = (k == 0) ? 64'd1000 : 64'h1_0000_0000;
        new_job(4 * k, k[0], `LG_POOL_SUM, oob, 64'h8000_0000_0000_0000, rows);
        for (int b = 0; b < 10; b++) begin
            lens.push_back($urandom_range(1, 40));
            for (int i = 0; i < lens[b]; i++) begin
                case (pick_value(
                    0, 7
                ))
                    0: vals.push_back(-longint'($urandom_range(1, 3)));
                    1: vals.push_back(longint'(rows));
                    2: vals.push_back(longint'(rows) + longint'($urandom_range(1, 1000)));
                    3: vals.push_back(longint'(rows - 1));
                    4: vals.push_back(0);
                    default: vals.push_back(longint'({$urandom(), $urandom()} % rows));
                endcase
            end
        end
        build_bags(4 * k, lens, vals);
        grant_bags(4 * k, 0, 10);
    end
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 20) begin
        fail($sformatf("%0d of 20 bags ended", count_state(BAG_ENDED)));
    end
endtask

// OOB ERROR in mid-bag while seven lanes are held, so every later bag reuses the eighth
task automatic test_oob_error_lane();
    int     lens           [$];
    longint vals           [$];
    int     lane_used = -1;
    longint frames_before;
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 7, 300, 300, 5000);
    hold_job[0] = 1'b1;
    grant_bags(0, 0, 7);
    while (frames < 7) begin
        @(posedge clk);
    end
    new_job(2, 1'b1, `LG_POOL_SUM, `LG_OOB_ERROR, 64'hFFFF_FFFF_FFFF_FFFF, 5000);
    for (int b = 0; b < 8; b++) begin
        lens.push_back(30);
        for (int i = 0; i < 30; i++) begin
            if ((b == 0 && i == 10) || (b == 3 && i == 0) || (b == 5 && i == 29)) begin
                vals.push_back(5000 + longint'(b));
            end else if (b == 6 && i == 4) begin
                vals.push_back(-5);
            end else begin
                vals.push_back(longint'($urandom_range(0, 4999)));
            end
        end
    end
    build_bags(2, lens, vals);
    frames_before = frames;
    grant_bags(2, 0, 8);
    while (frames - frames_before < 8) begin
        @(posedge clk);
        if (frm_valid && frm_job == 2) begin
            if (lane_used >= 0 && lane_used != int'(frm_lane)) begin
                fail("later bag framed on another lane");
            end
            lane_used = int'(frm_lane);
        end
        if (cycle > 400000) begin
            fail("timeout");
            break;
        end
    end
    repeat (3000) @(posedge clk);
    hold_job[0] = 1'b0;
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 15) begin
        fail($sformatf("%0d of 15 bags ended", count_state(BAG_ENDED)));
    end
endtask

// Error responses on offsets, indices and weights
task automatic test_read_errors();
    int     lens[$];
    longint vals[$];
    job_t   J;
    simple_job(0, 1'b0, `LG_POOL_WSUM, `LG_OOB_ERROR, 20, 20, 150, 100000);
    J                                                             = jobs[0];
    // offsets of bag 3 and bag 9
    beat_err[(J.off_base+4*3)>>6]                                 = `LG_AXI_RESP_SLVERR;
    beat_err[(J.off_base+4*10)>>6]                                = `LG_AXI_RESP_DECERR;
    // an index beat inside bag 5 and a weight beat inside bag 12
    beat_err[(J.idx_base+4*(mem_read(J.off_base+4*5, 4)+17))>>6]  = `LG_AXI_RESP_SLVERR;
    beat_err[(J.wgt_base+4*(mem_read(J.off_base+4*12, 4)+40))>>6] = `LG_AXI_RESP_DECERR;
    grant_bags(0, 0, 20);

    // 64-bit offsets split across two beats with the second one failing
    new_job(2, 1'b1, `LG_POOL_SUM, `LG_OOB_ERROR, 64'h8000_0000_0000_0000, 1000);
    jobs[2].off_base = (jobs[2].off_base & ~64'h3F) + 64'h38;
    for (int b = 0; b < 4; b++) begin
        lens.push_back(10);
        random_valid(vals, 10, 1000);
    end
    build_bags(2, lens, vals);
    beat_err[(jobs[2].off_base+8)>>6] = `LG_AXI_RESP_SLVERR;
    grant_bags(2, 0, 4);
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 24) begin
        fail($sformatf("%0d of 24 bags ended", count_state(BAG_ENDED)));
    end
endtask

task automatic test_malformed();
    int     lens[$];
    longint vals[$];
    for (int k = 0; k < 2; k++) begin
        lens.delete();
        vals.delete();
        new_job(2 * k, k[0], `LG_POOL_MEAN, `LG_OOB_ERROR, 64'h8000_0000_0000_0000, 1000);
        for (int b = 0; b < 8; b++) begin
            lens.push_back(10);
            random_valid(vals, 10, 1000);
        end
        build_bags(2 * k, lens, vals);
        // backwards, negative start, past the index count
        set_offset(2 * k, 2, 25);
        set_offset(2 * k, 5, -3);
        set_offset(2 * k, 8, 81);
        grant_bags(2 * k, 0, 8);
    end
    wait_settled(100000);
    if (count_state(BAG_ENDED) != 16) begin
        fail($sformatf("%0d of 16 bags ended", count_state(BAG_ENDED)));
    end
endtask

// A lone job keeps at least four bags staged while every lane is busy, and
// no more than the queue's share of eight
task automatic test_staging_one();
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 60, 32, 32, 100000);
    respect_cap = 1'b0;
    hold_free = 1'b1;
    grant_bags(0, 0, 60);
    repeat (3000) @(posedge clk);
    if (count_state(BAG_GRANTED) != 8) begin
        fail($sformatf("%0d bags staged with every lane held, expected 8", count_state(BAG_GRANTED)));
    end
    if (max_staged_ready < 4) begin
        fail($sformatf("only %0d staged bags had their first index block read", max_staged_ready));
    end
    $display("staged with first block read: %0d", max_staged_ready);
    hold_free = 1'b0;
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 60) begin
        fail($sformatf("%0d of 60 bags ended", count_state(BAG_ENDED)));
    end
endtask

task automatic test_staging_many();
    for (int k = 0; k < 6; k++) begin
        simple_job(2 * k + (k % 2), k[0], 2'(k % 4), `LG_OOB_SKIP, 25, 0, 50, 50000);
    end
    hold_free = 1'b1;
    for (int b = 0; b < 25; b++) begin
        for (int k = 0; k < 6; k++) begin
            grant_bags(2 * k + (k % 2), longint'(b), 1);
        end
    end
    repeat (3000) @(posedge clk);
    if (max_staged_ready < 4) begin
        fail($sformatf("only %0d staged bags had their first index block read", max_staged_ready));
    end
    hold_free = 1'b0;
    wait_settled(300000);
    if (count_state(BAG_ENDED) != 150) begin
        fail($sformatf("%0d of 150 bags ended", count_state(BAG_ENDED)));
    end
endtask

// A paused queue with a deep backlog keeps eight staged bags, and another
// queue's bags still stage and frame around them
task automatic test_pause_share();
    grant_t held_back[$];
    grant_t rest     [$];
    longint start;
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 60, 16, 32, 100000);
    simple_job(2, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 24, 0, 32, 100000);
    respect_cap = 1'b0;
    hold_free = 1'b1;
    grant_bags(0, 0, 60);
    repeat (3000) @(posedge clk);
    if (count_job_state(0, BAG_GRANTED) != 8) begin
        fail($sformatf("queue 0 holds %0d staged bags, expected 8", count_job_state(0, BAG_GRANTED)));
    end

    // Pause queue 0; its offer and later grants are held back
    q_frame_en[0] <= 1'b0;
    withdraw_queue = 0;
    foreach (grant_q[i]) begin
        if (grant_q[i].job == 0) begin
            held_back.push_back(grant_q[i]);
        end else begin
            rest.push_back(grant_q[i]);
        end
    end
    grant_q = rest;
    repeat (4) @(posedge clk);
    withdraw_queue = -1;
    held_back = {withdrawn_q, held_back};
    withdrawn_q.delete();

    grant_bags(2, 0, 24);
    hold_free = 1'b0;
    start = cycle;
    while (count_job_state(2, BAG_ENDED) < 24 && cycle - start < 100000) begin
        @(posedge clk);
    end
    if (count_job_state(2, BAG_ENDED) != 24) begin
        fail($sformatf("%0d of queue 1's 24 bags ended while queue 0 was paused", count_job_state(2, BAG_ENDED)));
    end
    if (count_job_state(0, BAG_GRANTED) != 8) begin
        fail($sformatf("paused queue 0 kept %0d staged bags, expected 8", count_job_state(0, BAG_GRANTED)));
    end

    // Resume queue 0
    q_frame_en[0] <= 1'b1;
    foreach (held_back[i]) begin
        grant_q.push_back(held_back[i]);
    end
    wait_settled(300000);
    if (count_state(BAG_ENDED) != 84) begin
        fail($sformatf("%0d of 84 bags ended", count_state(BAG_ENDED)));
    end
endtask

// A paused queue gives back its staged bags. They leave the pool once their
// reads are back, two other queues then fill all 16 entries, and the bags run
// when they are granted again after the queue resumes.
task automatic test_pause_give_back();
    grant_t held_back[$];
    grant_t given[$];
    grant_t rest     [$];
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 40, 16, 32, 100000);
    simple_job(4, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 8, 0, 32, 100000);
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_SKIP, 8, 0, 32, 100000);
    hold_free = 1'b1;
    grant_bags(0, 0, 40);
    repeat (3000) @(posedge clk);
    if (count_job_state(0, BAG_GRANTED) != 8) begin
        fail($sformatf("queue 0 holds %0d staged bags, expected 8", count_job_state(0, BAG_GRANTED)));
    end

    // Pause queue 0 and give back its staged bags
    q_frame_en[0] <= 1'b0;
    withdraw_queue = 0;
    foreach (grant_q[i]) begin
        if (grant_q[i].job == 0) begin
            held_back.push_back(grant_q[i]);
        end else begin
            rest.push_back(grant_q[i]);
        end
    end
    grant_q = rest;
    repeat (4) @(posedge clk);
    withdraw_queue = -1;
    held_back = {withdrawn_q, held_back};
    withdrawn_q.delete();
    for (longint unsigned b = 0; b < 40; b++) begin
        if (bag_state.exists(bag_key(0, b)) && bag_state[bag_key(0, b)] == BAG_GRANTED) begin
            grant_t g;
            g.job = 0;
            g.bag = longint'(b);
            given.push_back(g);
        end
    end
    unstage_request_queue = 0;
    unstage_request       = 1'b1;
    repeat (2000) @(posedge clk);

    // Queues 2 and 3 now fill the whole pool while the lanes are held
    grant_bags(4, 0, 8);
    grant_bags(6, 0, 8);
    repeat (3000) @(posedge clk);
    if (count_job_state(4, BAG_GRANTED) != 8 || count_job_state(6, BAG_GRANTED) != 8) begin
        fail($sformatf("queues 2 and 3 staged %0d and %0d of 8 bags beside paused queue 0",
                       count_job_state(4, BAG_GRANTED), count_job_state(6, BAG_GRANTED)));
    end

    // Resume queue 0; its given-back bags are granted again in bag order
    q_frame_en[0] <= 1'b1;
    hold_free = 1'b0;
    foreach (given[i]) grant_q.push_back(given[i]);
    foreach (held_back[i]) grant_q.push_back(held_back[i]);
    wait_settled(300000);
    if (count_state(BAG_ENDED) != 56) begin
        fail($sformatf("%0d of 56 bags ended", count_state(BAG_ENDED)));
    end
endtask

// A lane whose oldest slot never retires opens exactly 64 slots
task automatic test_window_limit();
    int     lens[$];
    longint vals[$];
    new_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 64'h8000_0000_0000_0000, 1000);
    lens.push_back(200);
    random_valid(vals, 200, 1000);
    build_bags(0, lens, vals);
    hold_job[0] = 1'b1;
    grant_bags(0, 0, 1);
    repeat (3000) @(posedge clk);
    if (lookups != 64) begin
        fail($sformatf("%0d lookups with the window held, expected 64", lookups));
    end
    if (max_open[0] != 64) begin
        fail($sformatf("lane 0 opened %0d slots, expected 64", max_open[0]));
    end
    hold_job[0] = 1'b0;
    wait_settled(100000);
endtask

// One lookup per cycle with all eight lanes busy
task automatic test_rate();
    real rate;
    p_lk_ready  = 100;
    p_retire    = 100;
    p_req_ready = 100;
    p_beat      = 100;
    p_foreign   = 0;
    lat_min     = 20;
    lat_max     = 80;
    simple_job(0, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 8, 4000, 4000, 1 << 24);
    grant_bags(0, 0, 8);
    wait_settled(200000);
    rate = (rate_cycles == 0) ? 0.0 : real'(rate_lookups) / real'(rate_cycles);
    $display("lookup rate with all lanes busy: %0d in %0d cycles (%f per cycle)", rate_lookups, rate_cycles, rate);
    if (rate_cycles < 1000 || rate < 0.95) begin
        fail("lookup rate below one per cycle");
    end
endtask

// Span and first-beat offset over every format with offsets sweeping the beat
task automatic test_span();
    longint unsigned strides[7] = '{4, 8, 12, 60, 64, 68, 4100};
    for (int k = 0; k < 12; k++) begin
        int     lens[$];
        longint vals[$];
        new_job(2 * k, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 64'h8000_0000_0000_0000, 1 << 20);
        jobs[2*k].fmt    = k % 6;
        jobs[2*k].dim    = (k < 6) ? 4 * $urandom_range(1, 40) : 4 * $urandom_range(200, 256);
        jobs[2*k].stride = strides[$urandom_range(0, 6)];
        for (int b = 0; b < 4; b++) begin
            lens.push_back(64);
            for (int i = 0; i < 64; i++) begin
                vals.push_back(64 * longint'(b) + longint'(i));
            end
        end
        build_bags(2 * k, lens, vals);
        grant_bags(2 * k, 0, 4);
    end
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 48) begin
        fail($sformatf("%0d of 48 bags ended", count_state(BAG_ENDED)));
    end
endtask

// Row errors in delivery stop lanes mid-bag
task automatic test_lane_stop(bit slow);
    if (slow) begin
        lat_min        = 100;
        lat_max        = 300;
        free_delay_max = 3;
    end
    simple_job(0, 1'b0, `LG_POOL_WSUM, `LG_OOB_ERROR, 40, 10, slow ? 400 : 120, 100000);
    grant_bags(0, 0, 40);
    for (int t = 0; t < 20000 && !all_settled(); t++) begin
        @(posedge clk);
        if ($urandom_range(1, 100) <= (slow ? 1 : 2)) begin
            int l = $urandom_range(0, LANES - 1);
            if (lane_active[l] && !lane_done[l] && !lane_stopped[l] && lane_next_slot[l] != 0) begin
                stop_request[l] = 1'b1;
            end
        end
    end
    wait_settled(200000);
    $display("stopped bags: %0d", count_state(BAG_STOPPED));
    if (count_state(BAG_STOPPED) == 0) begin
        fail("no bag was stopped");
    end
    if (count_state(BAG_ENDED) + count_state(BAG_STOPPED) != 40) begin
        fail("not every bag ended or stopped");
    end
endtask

// Abort of a queue whose staged reads are still in flight while another queue holds every lane
task automatic test_abort();
    bit seen;
    lat_min = 150;
    lat_max = 300;
    simple_job(10, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 60, 20, 80, 100000);
    simple_job(6, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 30, 20, 80, 100000);
    hold_job[10] = 1'b1;
    grant_bags(10, 0, 8);
    while (frames < 8) begin
        @(posedge clk);
    end
    grant_bags(6, 0, 12);
    seen = 1'b0;
    while (!seen) begin
        @(posedge clk);
        foreach (sreqs[i]) begin
            if (owner_queue(sreqs[i].addr) == 3 && sreqs[i].addr >= jobs[6].idx_base) begin
                seen = 1'b1;
            end
        end
    end
    abort_request[3] = 1'b1;
    drop_grants(6);
    @(posedge clk);
    grant_bags(10, 8, 52);
    repeat (100) @(posedge clk);
    hold_job[10] = 1'b0;
    wait_settled(400000);
    if (count_state(BAG_ENDED) != 60) begin
        fail($sformatf("%0d of queue 5's 60 bags ended", count_state(BAG_ENDED)));
    end
    retire_job(6);
    retire_job(10);

    // Every block came back to the pool
    lat_min = 4;
    lat_max = 60;
    simple_job(12, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 20, 5, 20, 1000);
    simple_job(14, 1'b1, `LG_POOL_SUM, `LG_OOB_ERROR, 20, 5, 20, 1000);
    hold_free = 1'b1;
    for (int b = 0; b < 20; b++) begin
        grant_bags(12, longint'(b), 1);
        grant_bags(14, longint'(b), 1);
    end
    repeat (3000) @(posedge clk);
    // Every staging entry is back: each holds a staged bag, and a grant
    // waits only at a queue's limit of eight
    if ($countones(u_dut.u_stage.valid_reg) != count_state(BAG_GRANTED)) begin
        fail($sformatf("%0d staging entries for %0d staged bags", $countones(u_dut.u_stage.valid_reg),
                       count_state(BAG_GRANTED)));
    end
    if (count_state(BAG_GRANTED) != 16 && !(grant_q.size() != 0 && queue_staged(grant_q[0].job / 2) >= 8)) begin
        fail($sformatf("%0d bags staged after the abort, expected 16", count_state(BAG_GRANTED)));
    end
    hold_free = 1'b0;
    wait_settled(200000);
endtask

// Abort with lanes of the queue running and bags staged
task automatic test_abort_busy();
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 40, 30, 200, 100000);
    simple_job(8, 1'b1, `LG_POOL_WSUM, `LG_OOB_SKIP, 40, 0, 100, 100000);
    for (int b = 0; b < 40; b++) begin
        grant_bags(6, longint'(b), 1);
        grant_bags(8, longint'(b), 1);
    end
    repeat (1500) @(posedge clk);
    abort_request[3] = 1'b1;
    drop_grants(6);
    wait_settled(400000);
    $display("queue 3 bags: %0d ended, %0d stopped, %0d dropped", count_state(BAG_ENDED) - 40, count_state(BAG_STOPPED
             ), count_state(BAG_DROPPED));
endtask

// An abort while one lane streams a long bag with fast index reads, so that
// items of the lane are in the issue pipeline when the abort arrives
task automatic test_abort_streaming();
    longint start;
    lat_min = 4;
    lat_max = 8;
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 1, 4000, 4000, 100000);
    grant_bags(6, 0, 1);
    start = lookups;
    while (lookups < start + 1000) begin
        @(posedge clk);
    end
    abort_request[3] = 1'b1;
    wait_settled(400000);
    if (count_state(BAG_STOPPED) != 1) begin
        fail($sformatf("%0d bags stopped by the abort, expected 1", count_state(BAG_STOPPED)));
    end
endtask

// Waits until the bag on offer belongs to none of the queues first to last
task automatic wait_offer_clear(int first, int last);
    while (bag_valid && int'(bag_job) / 2 >= first && int'(bag_job) / 2 <= last) begin
        @(posedge clk);
    end
endtask

// Waits up to limit cycles for index_q_busy of queue q to clear
task automatic wait_queue_free(int q, int limit, string what);
    int waited = 0;
    while (index_q_busy[q] && waited < limit) begin
        @(posedge clk);
        waited++;
    end
    if (index_q_busy[q]) begin
        fail($sformatf("queue %0d still busy %0d cycles after its abort (%s)", q, limit, what));
    end else begin
        $display("queue %0d free %0d cycles after its abort", q, waited);
    end
endtask

// Aborts of two queues in one cycle, a third in the next cycle and a fourth
// while the staged reads of the first three are still out, with a fifth queue
// running throughout
task automatic test_abort_together();
    lat_min = 150;
    lat_max = 300;
    for (int q = 3; q <= 7; q++) begin
        simple_job(2 * q, q[0], (q[0] ? `LG_POOL_WSUM : `LG_POOL_SUM), `LG_OOB_ERROR, 12, 20, 120, 100000);
    end
    for (int b = 0; b < 12; b++) begin
        for (int q = 3; q <= 7; q++) begin
            grant_bags(2 * q, longint'(b), 1);
        end
    end
    while (frames < 8) begin
        @(posedge clk);
    end
    repeat (100) @(posedge clk);
    for (int q = 3; q <= 6; q++) begin
        drop_grants(2 * q);
    end
    wait_offer_clear(3, 6);
    abort_request[3] = 1'b1;
    abort_request[4] = 1'b1;
    @(posedge clk);
    abort_request[5] = 1'b1;
    repeat (40) @(posedge clk);
    if (count_job_state(6, BAG_DROPPED) + count_job_state(8, BAG_DROPPED) + count_job_state(10, BAG_DROPPED) == 0) begin
        fail("no staged bag of queues 3 to 5 was dropped");
    end
    if (index_q_busy[5:3] == 3'b000) begin
        fail("queues 3 to 5 free 40 cycles after their aborts, with their staged reads still out");
    end
    abort_request[6] = 1'b1;
    @(posedge clk);
    for (int q = 3; q <= 6; q++) begin
        wait_queue_free(q, 1000, "together");
    end
    wait_settled(400000);
    for (int q = 3; q <= 6; q++) begin
        int granted = 0;
        foreach (bag_state[key]) begin
            if (int'(key >> 40) == 2 * q) begin
                granted++;
            end
        end
        if (count_job_state(2 * q, BAG_ENDED) + count_job_state(2 * q, BAG_STOPPED) +
            count_job_state(2 * q, BAG_DROPPED) != granted) begin
            fail($sformatf("queue %0d: not all of its %0d granted bags ended, stopped or dropped", q, granted));
        end
        if (count_job_state(2 * q, BAG_STOPPED) + count_job_state(2 * q, BAG_DROPPED) == 0) begin
            fail($sformatf("queue %0d lost nothing to its abort", q));
        end
        $display("queue %0d: %0d granted, %0d ended, %0d stopped, %0d dropped", q, granted,
                 count_job_state(2 * q, BAG_ENDED), count_job_state(2 * q, BAG_STOPPED),
                 count_job_state(2 * q, BAG_DROPPED));
    end
    if (count_job_state(14, BAG_ENDED) != 12) begin
        fail($sformatf("%0d of queue 7's 12 bags ended", count_job_state(14, BAG_ENDED)));
    end
endtask

// A lane aborted with waiters outstanding in its bank is framed again at once
// in its other bank, and is not framed a third time while the first bank
// still has waiters
task automatic test_abort_bank();
    longint start_frames;
    int left;
    for (int l = 0; l < LANES; l++) begin
        hold_bank[l][1] = 1'b1;
    end
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 8, 150, 200, 100000);
    grant_bags(6, 0, 8);
    while (frames < 8 || lookups < 8 * 40) begin
        @(posedge clk);
    end
    abort_request[3] = 1'b1;
    @(posedge clk);
    wait_queue_free(3, 500, "waiters held");
    left = 0;
    for (int l = 0; l < LANES; l++) begin
        left += left_waiters[l][1];
    end
    if (left == 0) begin
        fail("no waiter of the aborted lanes was held");
    end

    // The freed lanes move to bank 0 and take new bags at once
    start_frames = frames;
    simple_job(8, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 16, 1, 4, 100000);
    grant_bags(8, 0, 16);
    for (int t = 0; t < 3000 && frames < start_frames + 8; t++) begin
        @(posedge clk);
    end
    if (frames != start_frames + 8) begin
        fail($sformatf("%0d frames after the abort, expected 8", frames - start_frames));
    end
    if (frames_over_waiters < 8) begin
        fail($sformatf("%0d lanes framed while their left bank had waiters, expected 8", frames_over_waiters));
    end

    // Bank 1 is still held, so no lane may come back to it
    repeat (2000) @(posedge clk);
    if (frames != start_frames + 8) begin
        fail($sformatf("%0d frames while every lane's other bank was held, expected 8", frames - start_frames));
    end
    if (count_job_state(8, BAG_GRANTED) != 8 || count_job_state(8, BAG_ENDED) != 8) begin
        fail($sformatf("job 8: %0d staged and %0d ended, expected 8 and 8", count_job_state(8, BAG_GRANTED),
                       count_job_state(8, BAG_ENDED)));
    end
    if (!index_q_busy[4]) begin
        fail("queue 4 not busy with staged bags");
    end
    for (int l = 0; l < LANES; l++) begin
        hold_bank[l][1] = 1'b0;
    end
    wait_settled(200000);
    if (count_job_state(8, BAG_ENDED) != 16) begin
        fail($sformatf("%0d of job 8's 16 bags ended", count_job_state(8, BAG_ENDED)));
    end
endtask

// Queue of the item in issue stage k (1 to 3), or -1 when the stage is empty
function automatic int stage_queue(int k);
    case (k)
        1:       return u_dut.u_issue.p1_valid_reg ? lane_job[u_dut.u_issue.p1_lane_reg] / 2 : -1;
        2:       return u_dut.u_issue.p2_valid_reg ? lane_job[u_dut.u_issue.p2_lane_reg] / 2 : -1;
        default: return u_dut.u_issue.p3_valid_reg ? lane_job[u_dut.u_issue.p3_lane_reg] / 2 : -1;
    endcase
endfunction

// Aborts while the tracker takes no lookup at all: first of the queue whose
// items wait in the issue pipeline behind another queue's lookup, then of
// the queue whose lookup is on offer. Neither may wait for the tracker.
task automatic test_abort_lookup_stall();
    int front = -1;
    int behind;
    bit found = 1'b0;
    lat_min = 4;
    lat_max = 8;
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 4, 3000, 3000, 100000);
    simple_job(8, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 4, 3000, 3000, 100000);
    for (int b = 0; b < 4; b++) begin
        grant_bags(6, longint'(b), 1);
        grant_bags(8, longint'(b), 1);
    end
    while (frames < 8 || lookups < 400) begin
        @(posedge clk);
    end

    // Stop the tracker until its lookup and an item of the other queue meet
    for (int t = 0; t < 500 && !found; t++) begin
        p_lk_ready = 0;
        repeat (3) @(posedge clk);
        if (lk_valid) begin
            front = lane_job[lk_lane] / 2;
            for (int k = 1; k <= 3; k++) begin
                if (stage_queue(k) >= 0 && stage_queue(k) != front) begin
                    found = 1'b1;
                end
            end
        end
        if (!found) begin
            p_lk_ready = 80;
            repeat ($urandom_range(1, 12)) @(posedge clk);
        end
    end
    if (!found) begin
        fail("no lookup on offer with an item of the other queue behind it");
        p_lk_ready = 80;
        wait_settled(200000);
        return;
    end
    behind                = (front == 3) ? 4 : 3;

    abort_request[behind] = 1'b1;
    @(posedge clk);
    wait_queue_free(behind, 300, "behind a lookup the tracker does not take");
    if (!lk_valid || lane_job[lk_lane] / 2 != front) begin
        fail($sformatf("queue %0d's lookup left lk_* while the tracker took nothing", front));
    end

    abort_request[front] = 1'b1;
    @(posedge clk);
    wait_queue_free(front, 300, "its lookup not taken");
    if (lk_valid) begin
        fail("a lookup still on offer after both queues were aborted");
    end

    p_lk_ready = 80;
    wait_settled(200000);
    if (count_state(BAG_STOPPED) != 8) begin
        fail($sformatf("%0d bags stopped by the aborts, expected 8", count_state(BAG_STOPPED)));
    end
endtask

// An aborted lane that still waits for the bank it returns to holds nothing
// of its queue, so the abort does not wait for that bank. The lane is framed
// again only once the bank is idle, and a new job in the aborted queue's
// other slot runs normally after that.
task automatic test_abort_bank_wait();
    longint start_frames;
    longint start_lookups;
    for (int l = 0; l < LANES; l++) begin
        hold_bank[l][1] = 1'b1;
    end

    // Queue 3 leaves waiters in bank 1 of every lane
    simple_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 8, 150, 200, 100000);
    grant_bags(6, 0, 8);
    while (frames < 8 || lookups < 8 * 40) begin
        @(posedge clk);
    end
    abort_request[3] = 1'b1;
    @(posedge clk);
    wait_queue_free(3, 500, "lanes in bank 1");

    // Queue 4 runs in bank 0 and is aborted while bank 1 is still held
    start_frames  = frames;
    start_lookups = lookups;
    simple_job(8, 1'b1, `LG_POOL_WSUM, `LG_OOB_ERROR, 8, 150, 200, 100000);
    grant_bags(8, 0, 8);
    while (frames < start_frames + 8 || lookups < start_lookups + 8 * 40) begin
        @(posedge clk);
    end
    abort_request[4] = 1'b1;
    @(posedge clk);
    wait_queue_free(4, 500, "return bank held");
    if (u_dut.lane_busy != {LANES{1'b1}}) begin
        fail($sformatf("lanes %b released while the bank they return to was held", ~u_dut.lane_busy
             ));
    end

    // A job in queue 4's other slot is staged but waits for a lane
    simple_job(9, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 4, 1, 20, 100000);
    grant_bags(9, 0, 4);
    repeat (1500) @(posedge clk);
    if (frames != start_frames + 8) begin
        fail($sformatf(
             "%0d frames while every lane's return bank was held, expected 8", frames - start_frames
             ));
    end
    if (count_job_state(9, BAG_GRANTED) != 4) begin
        fail($sformatf("%0d of job 9's 4 bags staged", count_job_state(9, BAG_GRANTED)));
    end
    if (!index_q_busy[4]) begin
        fail("queue 4 not busy with its staged bags");
    end

    for (int l = 0; l < LANES; l++) begin
        hold_bank[l][1] = 1'b0;
    end
    wait_settled(200000);
    if (count_job_state(9, BAG_ENDED) != 4) begin
        fail($sformatf("%0d of job 9's 4 bags ended", count_job_state(9, BAG_ENDED)));
    end
endtask

// Reset in mid-traffic, then a grant in the first cycle after reset
task automatic test_reset();
    longint release_cycle;
    simple_job(0, 1'b0, `LG_POOL_WSUM, `LG_OOB_CLAMP, 60, 0, 100, 100000);
    grant_bags(0, 0, 60);
    repeat (2500) @(posedge clk);
    grant_q.delete();
    // Bags are written off only once the reset is in, because a grant or a
    // frame message of the edge that starts it is still seen by the models
    do_reset(3);
    foreach (bag_state[key]) begin
        if (bag_state[key] == BAG_GRANTED || bag_state[key] == BAG_FRAMED) begin
            bag_state[key] = BAG_DROPPED;
        end
    end
    wait_settled(1000);
    bag_state.delete();
    simple_job(2, 1'b1, `LG_POOL_SUM, `LG_OOB_SKIP, 20, 0, 60, 100000);
    grant_bags(2, 0, 20);
    grant_at_release = 1'b1;
    do_reset(4);
    release_cycle = cycle;
    @(posedge clk);
    grant_at_release = 1'b0;
    @(posedge clk);
    if (bag_state_of(2, 0) == 0 || grant_cycle[bag_key(2, 0)] != release_cycle + 1) begin
        fail("grant in the first cycle after reset was not taken");
    end
    wait_settled(200000);
    if (count_state(BAG_ENDED) != 20) begin
        fail($sformatf("%0d of 20 bags ended after reset", count_state(BAG_ENDED)));
    end
endtask

// A later job of a queue waits for the earlier job's last bag even when its own bags are ready first
task automatic test_queue_order();
    simple_job(2, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 3, 5, 10, 1000);
    simple_job(3, 1'b1, `LG_POOL_SUM, `LG_OOB_ERROR, 3, 5, 10, 1000);
    beat_delay[(jobs[2].off_base+4*2)>>6] = 400;
    beat_delay[(jobs[2].off_base+4*3)>>6] = 400;
    grant_bags(2, 0, 3);
    grant_bags(3, 0, 3);
    wait_settled(100000);
    if (count_state(BAG_ENDED) != 6) begin
        fail($sformatf("%0d of 6 bags ended", count_state(BAG_ENDED)));
    end
endtask

// Forgets the bags of a retired job, so that its slot can take new ones
function automatic void forget_job(int j);
    longint unsigned keys[$];
    foreach (bag_state[key]) begin
        if (int'(key >> 40) == j) begin
            keys.push_back(key);
        end
    end
    foreach (keys[i]) begin
        bag_state.delete(keys[i]);
        grant_cycle.delete(keys[i]);
    end
endfunction

// Slot 6 takes a new job the cycle after its old job's last bag ends, while
// queue 4 keeps the lanes and the staging pool busy. Old and new jobs differ
// in every field lg_index reads, and their indices are chosen so that rows,
// pads and bounds come out differently under the other job's fields.
task automatic test_slot_reuse();
    longint total = 0;
    simple_job(9, 1'b0, `LG_POOL_SUM, `LG_OOB_SKIP, 120, 10, 60, 100000);
    grant_bags(9, 0, 120);
    for (int round = 0; round < 6; round++) begin
        int     lens  [$];
        longint vals  [$];
        bit     second = round[0];
        int     nbags = $urandom_range(6, 16);
        if (round != 0) begin
            while (count_job_state(6, BAG_ENDED) != int'(jobs[6].bags)) begin
                @(posedge clk);
            end
            retire_job(6);
            forget_job(6);
        end
        if (second) begin
            new_job(6, 1'b1, `LG_POOL_WSUM, `LG_OOB_CLAMP, 64'd7, 200000);
            jobs[6].fmt = int'(`LG_FMT_INT8);
        end else begin
            new_job(6, 1'b0, `LG_POOL_SUM, `LG_OOB_ERROR, 64'hFFFF_FFFF_FFFF_FFFF, 1000);
            jobs[6].fmt = int'(`LG_FMT_FP32);
        end
        jobs[6].table_id = 20 + round;
        jobs[6].gen      = second;
        for (int b = 0; b < nbags; b++) begin
            lens.push_back($urandom_range(0, 30));
            for (int i = 0; i < lens[b]; i++) begin
                case ($urandom_range(0, 39))
                    0: vals.push_back(-1);
                    1: vals.push_back(7);
                    2: vals.push_back(longint'($urandom_range(1000, 199999)));
                    default: vals.push_back(longint'($urandom_range(0, 999)));
                endcase
            end
        end
        build_bags(6, lens, vals);
        grant_bags(6, 0, longint'(nbags));
        total += longint'(nbags);
    end
    wait_settled(400000);
    if (count_job_state(6, BAG_ENDED) != int'(jobs[6].bags)) begin
        fail($sformatf("%0d of the last job's %0d bags ended", count_job_state(6, BAG_ENDED), jobs[6].bags));
    end
    if (count_job_state(9, BAG_ENDED) != 120) begin
        fail($sformatf("%0d of job 9's 120 bags ended", count_job_state(9, BAG_ENDED)));
    end
    if (frames != total + 120) begin
        fail($sformatf("%0d frames, expected %0d", frames, total + 120));
    end
endtask

// Everything at once
task automatic test_random();
    int     jobs_used [$];
    int     first_slot[8];
    grant_t order     [8] [$];
    bit     retired   [NUM_JOBS];
    int     total = 0;
    for (int n = 0; n < 12; n++) begin
        int j;
        int lens[$];
        longint vals[$];
        longint unsigned rows = $urandom_range(0, 3) == 0 ? 64'h1_0000_0000 : longint'($urandom_range(1, 200000));
        bit idx64 = 1'($urandom_range(0, 1));
        longint unsigned pad = ($urandom_range(0, 1) == 0) ? 64'hFFFF_FFFF_FFFF_FFFF : longint'($urandom_range(0, 10));
        int nbags = $urandom_range(10, 40);
        int choice = $urandom_range(0, 19);
        // The last four jobs share a queue with one of the first four
        if (n < 8) begin
            first_slot[n] = $urandom_range(0, 1);
            j             = 4 * n + first_slot[n];
        end else begin
            j = 4 * (n - 8) + 1 - first_slot[n-8];
        end
        new_job(j, idx64, 2'($urandom_range(0, 3)), 2'($urandom_range(0, 2)), pad, rows);
        for (int b = 0; b < nbags; b++) begin
            lens.push_back(($urandom_range(0, 9) == 0) ? $urandom_range(100, 400) : $urandom_range(0, 40));
            for (int i = 0; i < lens[b]; i++) begin
                choice = $urandom_range(0, 19);
                case (choice)
                    0: vals.push_back(longint'(pad));
                    1: vals.push_back(-longint'($urandom_range(1, 9)));
                    2: vals.push_back(longint'(rows) + longint'($urandom_range(0, 5)));
                    default: vals.push_back(longint'({$urandom(), $urandom()} % rows));
                endcase
            end
        end
        build_bags(j, lens, vals);
        jobs_used.push_back(j);
        if ($urandom_range(0, 3) == 0) begin
            set_offset(j, longint'($urandom_range(1, nbags - 1)), -1);
        end
        for (int e = 0; e < 3; e++) begin
            if ($urandom_range(0, 2) == 0) begin
                beat_err[(jobs[j].idx_base+$urandom_range(0, vals.size())*(idx64?8 : 4))>>6] = 2'($urandom_range(2, 3));
            end
        end
        if ($urandom_range(0, 4) == 0) begin
            beat_err[(jobs[j].off_base+$urandom_range(0, nbags)*(idx64?8 : 4))>>6] = 2'd2;
        end
        for (int b = 0; b < nbags; b++) begin
            grant_t g;
            g.job = j;
            g.bag = longint'(b);
            order[n%8].push_back(g);
        end
        total += nbags;
    end

    // Queues take turns, and a queue grants its jobs in order
    for (int b = 0; b < 1000; b++) begin
        for (int q = 0; q < 8; q++) begin
            if (order[q].size() != 0) begin
                grant_q.push_back(order[q].pop_front());
            end
        end
    end
    for (int t = 0; t < 30000 && !all_settled(); t++) begin
        @(posedge clk);
        if ($urandom_range(1, 1000) <= 3) begin
            int l = $urandom_range(0, LANES - 1);
            if (lane_active[l] && !lane_done[l] && !lane_stopped[l] && lane_next_slot[l] != 0) begin
                stop_request[l] = 1'b1;
            end
        end
        if ($urandom_range(1, 1000) <= 5) begin
            q_frame_en[$urandom_range(0, 15)] <= 1'($urandom_range(0, 1));
        end
        if (t % 5000 == 4999) begin
            q_frame_en <= '1;
        end

        // A job whose bags have all ended leaves its slot, as its
        // completion record would free it
        if (t % 16 == 0) begin
            foreach (jobs_used[i]) begin
                automatic int j = jobs_used[i];
                if (job_valid[j] && !retired[j] &&
                    count_job_state(j, BAG_ENDED) + count_job_state(j, BAG_STOPPED) == int'(jobs[j].bags)) begin
                    retired[j] = 1'b1;
                    retire_job_q.push_back(j);
                end
            end
        end
        if ($urandom_range(1, 100) <= 1) begin
            p_lk_ready = $urandom_range(20, 100);
            p_retire   = $urandom_range(20, 100);
        end
    end
    q_frame_en <= '1;
    wait_settled(500000);
    if (count_state(BAG_ENDED) + count_state(BAG_STOPPED) != total) begin
        fail($sformatf("%0d of %0d bags ended or stopped", count_state(BAG_ENDED) + count_state(BAG_STOPPED), total));
    end
endtask

task automatic run_test(string name);
    case (name)
        "basic": test_basic();
        "edge_bags": test_edge_bags();
        "long_bags": test_long_bags();
        "idx_width": test_idx_width();
        "oob_clamp": test_oob_modes(`LG_OOB_CLAMP);
        "oob_skip": test_oob_modes(`LG_OOB_SKIP);
        "oob_error": test_oob_modes(`LG_OOB_ERROR);
        "oob_error_lane": test_oob_error_lane();
        "read_errors": test_read_errors();
        "malformed": test_malformed();
        "staging_one": test_staging_one();
        "staging_many": test_staging_many();
        "pause_share": test_pause_share();
        "pause_give_back": test_pause_give_back();
        "window_limit": test_window_limit();
        "rate": test_rate();
        "lane_stop": test_lane_stop(1'b0);
        "lane_stop_slow": test_lane_stop(1'b1);
        "span": test_span();
        "queue_order": test_queue_order();
        "abort": test_abort();
        "abort_busy": test_abort_busy();
        "abort_streaming": test_abort_streaming();
        "abort_together": test_abort_together();
        "abort_bank": test_abort_bank();
        "abort_lookup_stall": test_abort_lookup_stall();
        "abort_bank_wait": test_abort_bank_wait();
        "reset": test_reset();
        "slot_reuse": test_slot_reuse();
        "random": test_random();
        default: fail({"unknown test ", name});
    endcase
endtask
