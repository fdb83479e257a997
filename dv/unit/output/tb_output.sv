`include "lg_defines.vh"

// lg_output testbench: lanes of finished bags, a write memory with error
// responses, a stalling stream sink, completion records and update writes
module tb_output;

    localparam int LANES = `LG_NUM_LANES;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    // DUT ports
    wire                                m_axi_wr_awvalid;
    logic                               m_axi_wr_awready = 1'b0;
    wire  [            `LG_WR_ID_W-1:0] m_axi_wr_awid;
    wire  [             `LG_ADDR_W-1:0] m_axi_wr_awaddr;
    wire  [                        7:0] m_axi_wr_awlen;
    wire  [                        2:0] m_axi_wr_awsize;
    wire  [                        1:0] m_axi_wr_awburst;
    wire  [                        3:0] m_axi_wr_awcache;
    wire  [                        2:0] m_axi_wr_awprot;
    wire                                m_axi_wr_wvalid;
    logic                               m_axi_wr_wready = 1'b0;
    wire  [             `LG_DATA_W-1:0] m_axi_wr_wdata;
    wire  [             `LG_STRB_W-1:0] m_axi_wr_wstrb;
    wire                                m_axi_wr_wlast;
    logic                               m_axi_wr_bvalid = 1'b0;
    wire                                m_axi_wr_bready;
    logic [            `LG_WR_ID_W-1:0] m_axi_wr_bid = '0;
    logic [                        1:0] m_axi_wr_bresp = '0;
    wire                                m_axis_tvalid;
    logic                               m_axis_tready = 1'b0;
    wire  [             `LG_DATA_W-1:0] m_axis_tdata;
    wire  [             `LG_STRB_W-1:0] m_axis_tkeep;
    wire                                m_axis_tlast;
    wire  [            `LG_TUSER_W-1:0] m_axis_tuser;
    logic                               abort_valid = 1'b0;
    logic [         `LG_NUM_QUEUES-1:0] abort_mask = '0;
    logic [         `LG_NUM_QUEUES-1:0] abort_waiting = '0;
    wire  [         `LG_NUM_QUEUES-1:0] output_q_busy;
    logic                               jctx_valid = 1'b0;
    logic [              `LG_JOB_W-1:0] jctx_job = '0;
    logic [               `LG_XO_W-1:0] jctx_info = '0;
    logic [           `LG_NUM_JOBS-1:0] job_valid = '0;
    logic                               retire_valid = 1'b0;
    logic [              `LG_JOB_W-1:0] retire_job = '0;
    wire                                bag_done_valid;
    wire  [              `LG_JOB_W-1:0] bag_done_job;
    wire                                bag_done_err;
    logic                               cmp_valid = 1'b0;
    wire                                cmp_ready;
    logic [            `LG_QUEUE_W-1:0] cmp_queue = '0;
    logic [             `LG_ADDR_W-1:0] cmp_addr = '0;
    logic [               `LG_CR_W-1:0] cmp_data = '0;
    wire                                cmp_done_valid;
    wire  [            `LG_QUEUE_W-1:0] cmp_done_queue;
    wire  [                        1:0] cmp_done_resp;
    logic                               frm_valid = 1'b0;
    logic [             `LG_LANE_W-1:0] frm_lane = '0;
    logic [              `LG_JOB_W-1:0] frm_job = '0;
    logic [              `LG_BAG_W-1:0] frm_bag = '0;
    wire                                lane_free_valid;
    wire  [             `LG_LANE_W-1:0] lane_free_lane;
    logic [          `LG_NUM_LANES-1:0] lane_done = '0;
    logic [ `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause = '0;
    logic [        `LG_NUM_LANES*2-1:0] lane_resp = '0;
    logic [`LG_NUM_LANES*`LG_POS_W-1:0] lane_pos = '0;
    wire                                ro_req_valid;
    logic                               ro_req_ready = 1'b0;
    wire  [             `LG_LANE_W-1:0] ro_req_lane;
    wire                                ro_req_discard;
    logic                               ro_valid = 1'b0;
    wire                                ro_ready;
    logic [             `LG_LANE_W-1:0] ro_lane = '0;
    logic [            `LG_GROUP_W-1:0] ro_group = '0;
    logic [        `LG_LANE_DATA_W-1:0] ro_data = '0;
    logic [              `LG_LANES-1:0] ro_mask = '0;
    logic                               ro_last = 1'b0;
    logic                               uw_valid = 1'b0;
    wire                                uw_ready;
    logic [             `LG_ADDR_W-1:0] uw_addr = '0;
    logic [            `LG_BEATS_W-1:0] uw_beats = '0;
    logic [             `LG_DATA_W-1:0] uw_data = '0;
    logic [             `LG_STRB_W-1:0] uw_strb = '0;
    logic                               uw_last = 1'b0;
    wire                                uw_done_valid;
    wire  [                        1:0] uw_done_resp;
    // No UPDATE error records in this bench
    logic                               ue_valid = 1'b0;
    wire                                ue_ready;
    logic [              `LG_JOB_W-1:0] ue_job = '0;
    logic [              `LG_POS_W-1:0] ue_pos = '0;
    logic [               `LG_EC_W-1:0] ue_cause = '0;
    logic [                        1:0] ue_resp = 2'b00;
    wire                                ue_done_valid;
    wire  [                        1:0] ue_done_resp;

    lg_output u_dut (.*);

    int     errors = 0;
    bit     checking = 1'b1;
    longint cycle = 0;
    longint last_progress = 0;
    string  name;
    int     ready_pct = 60;
    int     sink_pct = 40;

    task automatic fail(input string text);
        if (errors < 25) $display("ERROR [%0d]: %s", cycle, text);
        errors++;
    endtask

    always @(posedge clk) cycle <= cycle + 1;

    // Admission sets a slot's valid bit on the edge that writes its context,
    // and completion clears it. Only lg_output is reset here, so the slots
    // outlive its resets.
    always @(posedge clk) begin
        if (jctx_valid) job_valid[jctx_job] <= 1'b1;
        if (retire_valid) job_valid[retire_job] <= 1'b0;
    end

    // Expected images
    byte           exp_mem             [longint];
    byte           mem                 [longint];
    int            exp_ok              [int];
    int            exp_err             [int];
    int            got_ok              [int];
    int            got_err             [int];
    int            exp_cmp_queue       [           $];
    int            exp_cmp_error       [           $];
    int            exp_discard         [longint];
    int            job_epoch           [`LG_NUM_JOBS] = '{default: -1};
    int            exp_updates = 0;
    int            got_updates = 0;
    int            pkt_count = 0;
    int            pkt_job_queue       [          32]                  [$];
    longint        pkt_bag             [int];
    logic   [71:0] pkt_user            [int];
    int            pkt_len             [int];
    byte           pkt_byte            [longint];
    int            got_packets = 0;
    longint        bad_lo              [           $];
    longint        bad_hi              [           $];
    int            bad_resp            [           $];
    int            exp_update_resp     [           $];
    longint        loose_lo            [           $];
    longint        loose_hi            [           $];
    bit            loose_seen          [           8]                  [$];
    int            interleaved = 0;
    int            exp_interleaved = 0;

    // A byte of a loose range may be left unwritten, because it belongs to a
    // result or update whose write failed in one of its bursts
    function automatic bit loose(input longint addr);
        foreach (loose_lo[k]) if (addr >= loose_lo[k] && addr < loose_hi[k]) return 1'b1;
        return 1'b0;
    endfunction

    // A slot admitted again numbers its bags from 0, so the admission count
    // of the slot is part of a bag's key
    function automatic longint bag_key(input int job, input int epoch, input longint bag);
        return ((longint'(epoch) * `LG_NUM_JOBS + job) <<< 32) + bag;
    endfunction

    task automatic load_expected(input string path);
        int fd, code, job, epoch, ok, err, len, queue, value;
        byte op;
        longint addr, bag;
        logic  [71:0] user;
        string        hex;
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "cannot open %s", path);
        forever begin
            code = $fscanf(fd, " %c", op);
            if (code != 1 || op == "Q") break;
            case (op)
                "M": begin
                    code = $fscanf(fd, "%h %d %s", addr, len, hex);
                    for (int i = 0; i < len; i++)
                    exp_mem[addr+i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
                end
                "S": begin
                    code = $fscanf(fd, "%d %d %h %d %s", job, bag, user, len, hex);
                    pkt_job_queue[job].push_back(pkt_count);
                    pkt_bag[pkt_count]  = bag;
                    pkt_user[pkt_count] = user;
                    pkt_len[pkt_count]  = len;
                    for (int i = 0; i < len; i++)
                    pkt_byte[longint'(pkt_count)*8192+i] =
                        byte'(hex.substr(2 * i, 2 * i + 1).atohex());
                    pkt_count++;
                end
                "D": begin
                    code         = $fscanf(fd, "%d %d %d", job, ok, err);
                    exp_ok[job]  = ok;
                    exp_err[job] = err;
                    got_ok[job]  = 0;
                    got_err[job] = 0;
                end
                "K": begin
                    code = $fscanf(fd, "%d %d", queue, value);
                    exp_cmp_queue.push_back(queue);
                    exp_cmp_error.push_back(value);
                end
                "Z": begin
                    code = $fscanf(fd, "%d %d %d %d", job, epoch, bag, value);
                    exp_discard[bag_key(job, epoch, bag)] = value;
                end
                "V":     code = $fscanf(fd, "%d", exp_updates);
                "H": begin
                    code = $fscanf(fd, "%d", value);
                    exp_update_resp.push_back(value);
                end
                "Y": begin
                    code = $fscanf(fd, "%h %d", addr, len);
                    if (loose_lo.size() == 8) $fatal(1, "more than 8 loose ranges");
                    loose_lo.push_back(addr);
                    loose_hi.push_back(addr + len);
                end
                "I":     code = $fscanf(fd, "%d", exp_interleaved);
                default: $fatal(1, "bad expected line %c", op);
            endcase
        end
        $fclose(fd);
    endtask

    // Lane model of lg_reduce
    bit            lane_busy [LANES];
    bit            lane_armed[LANES];
    int            lane_timer[LANES];
    int            lane_job  [LANES];
    int            lane_epoch[LANES];
    longint        lane_bag  [LANES];
    int            lane_dim  [LANES];
    logic   [31:0] lane_words[LANES] [1024];
    bit            lane_read [LANES];

    always @(negedge clk) begin
        for (int l = 0; l < LANES; l++) begin
            if (lane_armed[l]) begin
                if (lane_timer[l] == 0) begin
                    lane_armed[l] = 1'b0;
                    lane_done[l]  = 1'b1;
                end else begin
                    lane_timer[l]--;
                end
            end
        end
    end

    // Readout requests and groups
    bit ro_active = 1'b0;
    int ro_lane_index = 0;
    int ro_group_index = 0;
    bit ro_presented = 1'b0;

    always @(posedge clk) begin
        if (rst_n && ro_req_valid && ro_req_ready) begin
            int     lane;
            longint key;
            lane = int'(ro_req_lane);
            key  = bag_key(lane_job[lane], lane_epoch[lane], lane_bag[lane]);
            if (!lane_done[lane]) fail($sformatf("ro_req for lane %0d not done", lane));
            if (lane_read[lane]) fail($sformatf("second ro_req for lane %0d", lane));
            if (!checking) begin
            end else if (!exp_discard.exists(key)) begin
                fail($sformatf(
                     "ro_req for unexpected bag %0d of job %0d", lane_bag[lane], lane_job[lane]));
            end else if (exp_discard[key] != int'(ro_req_discard)) begin
                fail(
                    $sformatf(
                    "bag %0d of job %0d discard %0d", lane_bag[lane], lane_job[lane], ro_req_discard
                    ));
            end
            lane_read[lane] = 1'b1;
            if (!ro_req_discard) begin
                ro_active      <= 1'b1;
                ro_lane_index  <= lane;
                ro_group_index <= 0;
            end
        end
        if (rst_n && ro_valid && ro_ready) begin
            ro_presented <= 1'b0;
            if (ro_last) ro_active <= 1'b0;
            else ro_group_index <= ro_group_index + 1;
        end
    end

    always @(negedge clk) begin
        for (int l = 0; l < LANES; l++) begin
            if (lane_read[l]) lane_done[l] = 1'b0;
        end
        ro_req_ready = !ro_active && ($urandom_range(99) < ready_pct);
        if (ro_active && !ro_presented && ($urandom_range(99) < ready_pct)) begin
            int lane;
            lane     = ro_lane_index;
            ro_valid = 1'b1;
            ro_lane  = lane[`LG_LANE_W-1:0];
            ro_group = ro_group_index[`LG_GROUP_W-1:0];
            for (int i = 0; i < 64; i++) begin
                int element;
                element           = ro_group_index * 64 + i;
                ro_mask[i]        = (element < lane_dim[lane]);
                ro_data[i*32+:32] = (element < lane_dim[lane]) ? lane_words[lane][element] : 32'd0;
            end
            ro_last      = ((ro_group_index + 1) * 64 >= lane_dim[lane]);
            ro_presented = 1'b1;
        end else if (!ro_presented) begin
            ro_valid = 1'b0;
        end
    end

    // Lane release
    always @(posedge clk) begin
        if (rst_n && lane_free_valid) begin
            int lane;
            lane = int'(lane_free_lane);
            if (!lane_busy[lane] || !lane_read[lane])
                fail($sformatf("lane_free for lane %0d", lane));
            if (ro_active && ro_lane_index == lane)
                fail($sformatf("lane_free before readout of lane %0d", lane));
            lane_busy[lane] <= 1'b0;
            last_progress = cycle;
        end
    end

    // Write memory: AW, W with strobes, B in order per ID
    typedef struct {
        longint addr;
        int     beats;
        int     id;
    } burst_t;

    burst_t aw_queue          [$];
    bit     b_shown = 1'b0;
    int     w_beat = 0;
    bit     w_bad = 1'b0;
    int     data_id = -1;
    longint data_end = 0;
    int     records_since = 0;
    int     w_resp = 0;
    longint b_time            [4]       [$];
    int     b_resp_queue      [4]       [$];
    byte    w_pending_data    [longint];
    longint w_pending_addr    [$];

    function automatic int region_id(longint addr);
        if (addr >= 64'h4000_0000 && addr < 64'h6000_0000) return 2;
        if (addr >= 64'h6000_0000 && addr < 64'h8000_0000) return 3;
        if (addr >= 64'h8000_0000 && addr < 64'h1_0000_0000) return 1;
        return 0;
    endfunction

    always @(posedge clk) begin
        if (rst_n && m_axi_wr_awvalid && m_axi_wr_awready) begin
            burst_t burst;
            burst.addr  = longint'(m_axi_wr_awaddr);
            burst.beats = int'(m_axi_wr_awlen) + 1;
            burst.id    = int'(m_axi_wr_awid);
            if (m_axi_wr_awsize != 3'd6 || m_axi_wr_awburst != 2'd1 || m_axi_wr_awcache != 4'b0011 ||
                m_axi_wr_awprot != 3'b000)
                fail("AW attributes");
            if (burst.addr[5:0] != 0) fail($sformatf("AWADDR %h not aligned", burst.addr));
            if (burst.beats > 64) fail($sformatf("AWLEN %0d", m_axi_wr_awlen));
            if ((burst.addr & 64'hFFF) + burst.beats * 64 > 4096)
                fail($sformatf("burst %h crosses 4 KB", burst.addr));
            if (burst.id != region_id(burst.addr))
                fail($sformatf("AWID %0d at %h", burst.id, burst.addr));
            aw_queue.push_back(burst);
            // A record between two bursts of one ID that continue each other
            if (burst.id == 0 || burst.id == 3) begin
                if (records_since != 0 && burst.id == data_id && burst.addr == data_end)
                    interleaved++;
                data_id       = burst.id;
                data_end      = burst.addr + 64 * burst.beats;
                records_since = 0;
            end else begin
                records_since++;
            end
            last_progress = cycle;
        end
        if (rst_n && m_axi_wr_wvalid && m_axi_wr_wready) begin
            burst_t burst;
            longint base;
            if (aw_queue.size() == 0) begin
                fail("W beat without AW");
            end else begin
                burst = aw_queue[0];
                base  = burst.addr + 64 * w_beat;
                for (int i = 0; i < 64; i++) begin
                    if (m_axi_wr_wstrb[i]) begin
                        for (int k = 0; k < bad_lo.size(); k++) begin
                            if (base + i >= bad_lo[k] && base + i < bad_hi[k]) begin
                                w_bad  = 1'b1;
                                w_resp = bad_resp[k];
                            end
                        end
                        w_pending_data[base+i] = byte'(m_axi_wr_wdata[i*8+:8]);
                        w_pending_addr.push_back(base + i);
                    end
                end
                w_beat++;
                if (m_axi_wr_wlast != (w_beat == burst.beats))
                    fail($sformatf("WLAST at beat %0d of %0d", w_beat, burst.beats));
                if (w_beat == burst.beats) begin
                    // A failed burst leaves memory unchanged
                    if (!w_bad) begin
                        foreach (w_pending_addr[k]) begin
                            if (mem.exists(w_pending_addr[k]))
                                fail($sformatf("byte %h written twice", w_pending_addr[k]));
                            mem[w_pending_addr[k]] = w_pending_data[w_pending_addr[k]];
                        end
                    end
                    w_pending_addr.delete();
                    w_pending_data.delete();
                    foreach (loose_lo[k]) begin
                        if (burst.addr < loose_hi[k] && burst.addr + 64 * burst.beats > loose_lo[k])
                            loose_seen[k].push_back(w_bad);
                    end
                    b_time[burst.id].push_back(cycle + $urandom_range(1, 40));
                    b_resp_queue[burst.id].push_back(w_bad ? w_resp : 0);
                    void'(aw_queue.pop_front());
                    w_beat = 0;
                    w_bad  = 1'b0;
                end
            end
            last_progress = cycle;
        end
        if (rst_n && m_axi_wr_bvalid && m_axi_wr_bready) begin
            void'(b_time[m_axi_wr_bid].pop_front());
            void'(b_resp_queue[m_axi_wr_bid].pop_front());
            b_shown <= 1'b0;
        end
    end

    always @(negedge clk) begin
        m_axi_wr_awready = ($urandom_range(99) < ready_pct);
        m_axi_wr_wready  = (aw_queue.size() != 0) && ($urandom_range(99) < ready_pct);
        if (!b_shown) begin
            int start;
            m_axi_wr_bvalid = 1'b0;
            start           = $urandom_range(3);
            for (int k = 0; k < 4; k++) begin
                int id;
                id = (start + k) % 4;
                if (!m_axi_wr_bvalid && b_time[id].size() != 0 && b_time[id][0] <= cycle) begin
                    m_axi_wr_bvalid = 1'b1;
                    m_axi_wr_bid    = id[`LG_WR_ID_W-1:0];
                    m_axi_wr_bresp  = b_resp_queue[id][0][1:0];
                    b_shown         = 1'b1;
                end
            end
        end
    end

    // Stream sink
    logic [71:0] s_user;
    byte         s_data [$];

    always @(negedge clk) m_axis_tready = ($urandom_range(99) < sink_pct);

    always @(posedge clk) begin
        if (rst_n && m_axis_tvalid && m_axis_tready) begin
            if (s_data.size() == 0) s_user = m_axis_tuser;
            else if (m_axis_tuser !== s_user) fail("TUSER changed inside a packet");
            if (!m_axis_tlast && m_axis_tkeep !== '1) fail("TKEEP not full before the last beat");
            for (int i = 0; i < 64; i++) begin
                if (m_axis_tkeep[i]) s_data.push_back(byte'(m_axis_tdata[i*8+:8]));
                if (i > 0 && m_axis_tkeep[i] && !m_axis_tkeep[i-1]) fail("TKEEP has a gap");
            end
            if (m_axis_tlast) begin
                if (checking) check_packet();
                s_data.delete();
            end
            last_progress = cycle;
        end
    end

    task automatic check_packet();
        int job, index, queue;
        bit found;
        queue = int'(s_user[3:0]);
        found = 1'b0;
        // The job is not in TUSER, so find the packet among the queue's jobs
        for (int j = queue * 2; j < queue * 2 + 2; j++) begin
            if (!found && pkt_job_queue[j].size() != 0 && pkt_user[pkt_job_queue[j][0]] == s_user) begin
                found = 1'b1;
                job   = j;
            end
        end
        if (!found) begin
            fail($sformatf("packet with TUSER %h is not the next one of its job", s_user));
        end else begin
            index = pkt_job_queue[job].pop_front();
            if (s_data.size() != pkt_len[index])
                fail($sformatf(
                     "packet of bag %0d has %0d bytes, expected %0d",
                     pkt_bag[index],
                     s_data.size(),
                     pkt_len[index]
                     ));
            for (int i = 0; i < s_data.size() && i < pkt_len[index]; i++) begin
                if (s_data[i] != pkt_byte[longint'(index)*8192+i]) begin
                    fail($sformatf(
                         "packet of bag %0d byte %0d %h expected %h",
                         pkt_bag[index],
                         i,
                         s_data[i],
                         pkt_byte[longint'(index)*8192+i]
                         ));
                    break;
                end
            end
            got_packets++;
        end
        s_data.delete();
    endtask

    // Done reports
    int got_cmp = 0;

    always @(posedge clk) begin
        if (rst_n && bag_done_valid) begin
            int job;
            job = int'(bag_done_job);
            if (!checking) begin
            end else if (!exp_ok.exists(job)) fail($sformatf("bag_done for job %0d", job));
            else if (bag_done_err) got_err[job]++;
            else got_ok[job]++;
            last_progress = cycle;
        end
        if (rst_n && cmp_done_valid && checking) begin
            if (got_cmp >= exp_cmp_queue.size()) begin
                fail("extra cmp_done");
            end else begin
                if (int'(cmp_done_queue) != exp_cmp_queue[got_cmp])
                    fail($sformatf(
                         "cmp_done queue %0d expected %0d", cmp_done_queue, exp_cmp_queue[got_cmp]
                         ));
                if (int'(cmp_done_resp) != exp_cmp_error[got_cmp])
                    fail($sformatf(
                         "cmp_done resp %0d expected %0d", cmp_done_resp, exp_cmp_error[got_cmp]));
            end
            got_cmp++;
            last_progress = cycle;
        end
        if (rst_n && uw_done_valid && checking) begin
            if (got_updates < exp_update_resp.size() &&
                int'(uw_done_resp) != exp_update_resp[got_updates])
                fail($sformatf(
                     "update write %0d response %0d expected %0d",
                     got_updates,
                     uw_done_resp,
                     exp_update_resp[got_updates]
                     ));
            got_updates++;
        end
    end

    // Completion and update drivers
    logic [`LG_ADDR_W-1:0] cmp_addr_q       [$];
    logic [  `LG_CR_W-1:0] cmp_data_q       [$];
    int                    cmp_queue_q      [$];
    logic [`LG_ADDR_W-1:0] uw_addr_q        [$];
    int                    uw_beats_q       [$];
    logic [`LG_DATA_W-1:0] uw_data_q        [$];
    logic [`LG_STRB_W-1:0] uw_strb_q        [$];
    int                    uw_left = 0;
    int                    uw_gap = 0;
    int                    uw_wait = 0;
    bit                    cmp_taken = 1'b0;
    bit                    uw_taken = 1'b0;

    always @(posedge clk) begin
        cmp_taken <= rst_n && cmp_valid && cmp_ready;
        uw_taken  <= rst_n && uw_valid && uw_ready;
    end

    always @(negedge clk) begin
        if (cmp_taken) cmp_valid = 1'b0;
        if (!cmp_valid && cmp_addr_q.size() != 0) begin
            cmp_valid = 1'b1;
            cmp_addr  = cmp_addr_q.pop_front();
            cmp_data  = cmp_data_q.pop_front();
            cmp_queue = cmp_queue_q.pop_front();
        end
        if (uw_taken) begin
            uw_valid = 1'b0;
            uw_wait  = uw_gap;
            if (uw_last) uw_left = 0;
        end
        // Update beats every uw_gap + 1 cycles at most, as lg_update computes them
        if (!uw_valid && uw_wait != 0) begin
            uw_wait--;
        end else if (!uw_valid && uw_data_q.size() != 0) begin
            if (uw_left == 0) begin
                uw_addr  = uw_addr_q.pop_front();
                uw_left  = uw_beats_q.pop_front();
                uw_beats = uw_left[`LG_BEATS_W-1:0];
            end else begin
                uw_left--;
            end
            uw_valid = 1'b1;
            uw_data  = uw_data_q.pop_front();
            uw_strb  = uw_strb_q.pop_front();
            uw_last  = (uw_left == 1);
        end
    end

    // Scenario
    int job_dim[`LG_NUM_JOBS];

    task automatic play(input string path);
        int
            fd,
            code,
            job,
            dim,
            bf16,
            stream,
            stride,
            lane,
            cause,
            resp,
            delay,
            count,
            queue,
            beats,
            len;
        byte op;
        longint bag, pos, base, err_base, addr;
        logic [31:0] tag, word;
        logic [255:0] record;
        logic [511:0] data;
        logic [ 63:0] strb;
        logic [ 31:0] words  [1024];
        fd = $fopen(path, "r");
        if (fd == 0) $fatal(1, "cannot open %s", path);
        forever begin
            code = $fscanf(fd, " %c", op);
            if (code != 1 || op == "Q") break;
            case (op)
                "J": begin
                    code = $fscanf(
                        fd,
                        "%d %h %d %d %d %h %d %h",
                        job,
                        tag,
                        dim,
                        bf16,
                        stream,
                        base,
                        stride,
                        err_base
                    );
                    if (job_valid[job]) $fatal(1, "job slot %0d admitted twice", job);
                    jctx_valid                           = 1'b1;
                    jctx_job                             = job[`LG_JOB_W-1:0];
                    jctx_info                            = '0;
                    jctx_info[`LG_XO_TAG+:32]            = tag;
                    jctx_info[`LG_XO_TBL_DIM+:`LG_DIM_W] = dim[`LG_DIM_W-1:0];
                    jctx_info[`LG_XO_OUT_BF16]           = bf16[0];
                    jctx_info[`LG_XO_OUT_STREAM]         = stream[0];
                    jctx_info[`LG_XO_OUT_BASE+:64]       = base;
                    jctx_info[`LG_XO_OUT_STRIDE+:32]     = stride;
                    jctx_info[`LG_XO_ERR_BASE+:64]       = err_base;
                    job_dim[job]                         = dim;
                    job_epoch[job]++;
                    @(negedge clk);
                    jctx_valid = 1'b0;
                    jctx_info  = 'x;
                end
                "B": begin
                    code = $fscanf(
                        fd,
                        "%d %d %d %d %d %d %d %d",
                        lane,
                        job,
                        bag,
                        cause,
                        resp,
                        pos,
                        delay,
                        count
                    );
                    for (int i = 0; i < count; i++) begin
                        code     = $fscanf(fd, "%h", word);
                        words[i] = word;
                    end
                    while (lane_busy[lane]) @(negedge clk);
                    for (int i = 0; i < count; i++) lane_words[lane][i] = words[i];
                    lane_busy[lane]                     = 1'b1;
                    lane_read[lane]                     = 1'b0;
                    lane_job[lane]                      = job;
                    lane_epoch[lane]                    = job_epoch[job];
                    lane_bag[lane]                      = bag;
                    lane_dim[lane]                      = job_dim[job];
                    lane_cause[lane*`LG_EC_W+:`LG_EC_W] = cause[`LG_EC_W-1:0];
                    lane_resp[lane*2+:2]                = resp[1:0];
                    lane_pos[lane*`LG_POS_W+:`LG_POS_W] = pos[`LG_POS_W-1:0];
                    frm_valid                           = 1'b1;
                    frm_lane                            = lane[`LG_LANE_W-1:0];
                    frm_job                             = job[`LG_JOB_W-1:0];
                    frm_bag                             = bag[`LG_BAG_W-1:0];
                    @(negedge clk);
                    frm_valid        = 1'b0;
                    lane_timer[lane] = delay;
                    lane_armed[lane] = 1'b1;
                    last_progress    = cycle;
                end
                "C": begin
                    code = $fscanf(fd, "%d %h %h", queue, addr, record);
                    cmp_queue_q.push_back(queue);
                    cmp_addr_q.push_back(addr);
                    cmp_data_q.push_back(record);
                end
                "U": begin
                    code = $fscanf(fd, "%h %d", addr, beats);
                    uw_addr_q.push_back(addr);
                    uw_beats_q.push_back(beats);
                    for (int b = 0; b < beats; b++) begin
                        code = $fscanf(fd, "%h %h", data, strb);
                        uw_data_q.push_back(data);
                        uw_strb_q.push_back(strb);
                    end
                end
                "P":     checking = 1'b0;
                "R": begin
                    code  = $fscanf(fd, "%d", count);
                    rst_n = 1'b0;
                    repeat (count) @(negedge clk);
                    // The memory and the sink are reset with the engine
                    for (int l = 0; l < LANES; l++) begin
                        lane_busy[l]  = 1'b0;
                        lane_armed[l] = 1'b0;
                        lane_read[l]  = 1'b0;
                        lane_done[l]  = 1'b0;
                    end
                    ro_active    = 1'b0;
                    ro_presented = 1'b0;
                    ro_valid     = 1'b0;
                    aw_queue.delete();
                    for (int id = 0; id < 4; id++) begin
                        b_time[id].delete();
                        b_resp_queue[id].delete();
                    end
                    b_shown         = 1'b0;
                    m_axi_wr_bvalid = 1'b0;
                    w_beat          = 0;
                    w_bad           = 1'b0;
                    w_pending_addr.delete();
                    w_pending_data.delete();
                    s_data.delete();
                    mem.delete();
                    cmp_addr_q.delete();
                    cmp_data_q.delete();
                    cmp_queue_q.delete();
                    cmp_valid = 1'b0;
                    uw_addr_q.delete();
                    uw_beats_q.delete();
                    uw_data_q.delete();
                    uw_strb_q.delete();
                    uw_valid = 1'b0;
                    uw_left  = 0;
                    uw_wait  = 0;
                    bad_lo.delete();
                    bad_hi.delete();
                    bad_resp.delete();
                    rst_n = 1'b1;
                    #1;
                    if (m_axi_wr_awvalid || m_axi_wr_wvalid || m_axis_tvalid || bag_done_valid ||
                        cmp_done_valid || lane_free_valid || ro_req_valid || output_q_busy != '0) begin
                        fail("outputs after reset");
                    end
                    checking = 1'b1;
                end
                "G":     code = $fscanf(fd, "%d", sink_pct);
                "T":     code = $fscanf(fd, "%d", uw_gap);
                "F": begin
                    // Completion of a job once the given number of its bags have ended
                    code = $fscanf(fd, "%d %d", job, count);
                    while (got_ok[job] + got_err[job] < count) @(negedge clk);
                    retire_valid = 1'b1;
                    retire_job   = job[`LG_JOB_W-1:0];
                    @(negedge clk);
                    retire_valid  = 1'b0;
                    last_progress = cycle;
                end
                "W": begin
                    code = $fscanf(fd, "%d", count);
                    repeat (count) @(negedge clk);
                end
                "N": begin
                    // Abort of a queue mask for one cycle, checked by the next A
                    code          = $fscanf(fd, "%h", queue);
                    abort_valid   = 1'b1;
                    abort_mask    = queue[`LG_NUM_QUEUES-1:0];
                    abort_waiting = abort_waiting | abort_mask;
                    @(negedge clk);
                    abort_valid = 1'b0;
                end
                "A": begin
                    // Abort of a queue mask; these queues and those of earlier
                    // N lines must be free within the given number of cycles,
                    // whatever the sink does
                    code          = $fscanf(fd, "%h %d", queue, count);
                    abort_valid   = 1'b1;
                    abort_mask    = queue[`LG_NUM_QUEUES-1:0];
                    abort_waiting = abort_waiting | abort_mask;
                    @(negedge clk);
                    abort_valid = 1'b0;
                    len         = 1;
                    while (|(output_q_busy & abort_waiting) && len < count) begin
                        @(negedge clk);
                        len++;
                    end
                    if (|(output_q_busy & abort_waiting))
                        fail($sformatf(
                             "queues %h still busy %0d cycles after their abort",
                             output_q_busy & abort_waiting,
                             count
                             ));
                    else
                        $display(
                            "- abort of queues %h: output free after %0d cycles", abort_waiting, len
                        );
                    abort_waiting = '0;
                    last_progress = cycle;
                end
                "X": begin
                    code = $fscanf(fd, "%h %d %d", addr, len, resp);
                    bad_lo.push_back(addr);
                    bad_hi.push_back(addr + len);
                    bad_resp.push_back(resp);
                end
                default: $fatal(1, "bad scenario line %c", op);
            endcase
        end
        $fclose(fd);
    endtask

    function automatic bit all_done();
        foreach (exp_ok[job]) begin
            if (got_ok[job] != exp_ok[job] || got_err[job] != exp_err[job]) return 1'b0;
        end
        return (got_cmp == exp_cmp_queue.size()) && (got_updates == exp_updates) &&
               (got_packets == pkt_count);
    endfunction

    initial begin
        string scn_path;
        string exp_path;
        if (!$value$plusargs("name=%s", name)) name = "output";
        if (!$value$plusargs("scn=%s", scn_path)) $fatal(1, "no +scn");
        if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "no +exp");
        void'($value$plusargs("ready=%d", ready_pct));
        void'($value$plusargs("sink=%d", sink_pct));
        load_expected(exp_path);
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        play(scn_path);
        while (!all_done() && cycle - last_progress < 5000) @(negedge clk);
        repeat (50) @(negedge clk);

        // Final images
        foreach (exp_ok[job]) begin
            if (got_ok[job] != exp_ok[job] || got_err[job] != exp_err[job]) begin
                fail($sformatf(
                     "job %0d bag_done %0d ok %0d err, expected %0d %0d",
                     job,
                     got_ok[job],
                     got_err[job],
                     exp_ok[job],
                     exp_err[job]
                     ));
            end
        end
        if (got_cmp != exp_cmp_queue.size())
            fail($sformatf("%0d cmp_done of %0d", got_cmp, exp_cmp_queue.size()));
        if (got_updates != exp_updates)
            fail($sformatf("%0d uw_done of %0d", got_updates, exp_updates));
        if (got_packets != pkt_count) fail($sformatf("%0d packets of %0d", got_packets, pkt_count));
        begin
            int mismatches;
            mismatches = 0;
            foreach (exp_mem[addr]) begin
                if (!mem.exists(addr) && loose(addr)) begin
                end else if (!mem.exists(addr) || mem[addr] != exp_mem[addr]) begin
                    if (mismatches < 5)
                        fail($sformatf(
                             "memory %h = %h expected %h",
                             addr,
                             mem.exists(
                                 addr
                             ) ? mem[addr] : 8'hxx,
                             exp_mem[addr]
                             ));
                    mismatches++;
                end
            end
            foreach (mem[addr]) begin
                if (!exp_mem.exists(addr)) begin
                    if (mismatches < 10) fail($sformatf("unexpected write at %h", addr));
                    mismatches++;
                end
            end
            if (mismatches != 0) fail($sformatf("%0d memory bytes wrong", mismatches));
        end
        // Each loose range must have seen a failed burst between two that
        // were written, so the failure was on a middle sub-burst
        foreach (loose_lo[k]) begin
            int first_bad;
            int last_bad;
            first_bad = -1;
            last_bad  = -1;
            foreach (loose_seen[k][i]) begin
                if (loose_seen[k][i]) begin
                    if (first_bad < 0) first_bad = i;
                    last_bad = i;
                end
            end
            if (first_bad <= 0 || last_bad < 0 || last_bad >= loose_seen[k].size() - 1)
                fail($sformatf(
                     "no failed middle burst at %h (%0d bursts)", loose_lo[k], loose_seen[k].size()
                     ));
        end
        $display("- %0d records between two bursts of one ID", interleaved);
        if (interleaved < exp_interleaved)
            fail($sformatf(
                 "%0d records between bursts, expected at least %0d", interleaved, exp_interleaved
                 ));
        if (output_q_busy != '0) fail($sformatf("output_q_busy %h at the end", output_q_busy));
        for (int l = 0; l < LANES; l++)
        if (lane_busy[l]) fail($sformatf("lane %0d never freed", l));

        if (errors == 0) begin
            $display("PASS %s: %0d bytes, %0d packets, %0d completions", name, exp_mem.num(),
                     got_packets, got_cmp);
            $finish;
        end else begin
            $display("FAIL %s: %0d errors", name, errors);
            $fatal(1);
        end
    end

    // Watchdog
    always @(posedge clk) begin
        if (rst_n && cycle - last_progress > 50000) begin
            $display("FAIL %s: no progress for 50000 cycles", name);
            $fatal(1);
        end
    end

endmodule

bind lg_output_stream lg_output_stream_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_stream_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .read_valid(read_valid_reg),
    .out_ready (out_ready)
);

bind lg_output lg_output_abort_sva #(
    .JobW(JOB_W)
) u_abort_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort_valid  (abort_valid),
    .abort_mask   (abort_mask),
    .output_q_busy(output_q_busy),
    .lane_busy    (lane_busy_reg),
    .lane_job     (lane_job_reg),
    .free_valid   (lane_free_valid_reg),
    .free_lane    (lane_free_lane_reg)
);
