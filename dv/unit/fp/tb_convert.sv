`include "lg_defines.vh"

// Chunk testbench for lg_convert with random gaps, backpressure and a reset
module tb_convert;

    localparam int LANES = `LG_LANES;
    localparam int MAX_CHUNKS = 200000;

    logic                             clk = 1'b0;
    logic                             rst_n = 1'b0;
    logic                             dl_valid = 1'b0;
    logic                             dl_ready;
    logic [           `LG_LANE_W-1:0] dl_lane = '0;
    logic [            `LG_JOB_W-1:0] dl_job = '0;
    logic                             dl_update = 1'b0;
    logic [          `LG_USLOT_W-1:0] dl_uslot = '0;
    logic [          `LG_GROUP_W-1:0] dl_group = '0;
    logic                             dl_half = 1'b0;
    logic [            `LG_LANES-1:0] dl_mask = '0;
    logic                             dl_first = 1'b0;
    logic                             dl_last = 1'b0;
    logic [            `LG_FMT_W-1:0] dl_fmt = '0;
    logic [     `LG_CHUNK_DATA_W-1:0] dl_data = '0;
    logic [                     31:0] dl_weight = '0;
    logic [                     31:0] dl_scale = '0;
    logic [                     31:0] dl_bias = '0;
    logic                             dl_end = 1'b0;
    logic [         `LG_BAGLEN_W-1:0] dl_count = '0;
    logic [             `LG_EC_W-1:0] dl_cause = '0;
    logic [                      1:0] dl_resp = '0;
    logic [            `LG_POS_W-1:0] dl_pos = '0;
    logic                             cv_valid;
    logic [           `LG_LANE_W-1:0] cv_lane;
    logic [            `LG_JOB_W-1:0] cv_job;
    logic                             cv_update;
    logic [          `LG_USLOT_W-1:0] cv_uslot;
    logic [          `LG_GROUP_W-1:0] cv_group;
    logic [            `LG_LANES-1:0] cv_mask;
    logic                             cv_first;
    logic                             cv_last;
    logic [      `LG_LANE_DATA_W-1:0] cv_data;
    logic [                     31:0] cv_weight;
    logic                             cv_end;
    logic [         `LG_BAGLEN_W-1:0] cv_count;
    logic [             `LG_EC_W-1:0] cv_cause;
    logic [                      1:0] cv_resp;
    logic [            `LG_POS_W-1:0] cv_pos;
    logic                             cv_ready = 1'b1;
    logic [        `LG_NUM_LANES-1:0] lane_busy;

    always #5 clk = ~clk;

    lg_convert u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .dl_valid (dl_valid),
        .dl_ready (dl_ready),
        .dl_lane  (dl_lane),
        .dl_job   (dl_job),
        .dl_update(dl_update),
        .dl_uslot (dl_uslot),
        .dl_group (dl_group),
        .dl_half  (dl_half),
        .dl_mask  (dl_mask),
        .dl_first (dl_first),
        .dl_last  (dl_last),
        .dl_fmt   (dl_fmt),
        .dl_data  (dl_data),
        .dl_weight(dl_weight),
        .dl_scale (dl_scale),
        .dl_bias  (dl_bias),
        .dl_end   (dl_end),
        .dl_count (dl_count),
        .dl_cause (dl_cause),
        .dl_resp  (dl_resp),
        .dl_pos   (dl_pos),
        .cv_valid (cv_valid),
        .cv_lane  (cv_lane),
        .cv_job   (cv_job),
        .cv_update(cv_update),
        .cv_uslot (cv_uslot),
        .cv_group (cv_group),
        .cv_mask  (cv_mask),
        .cv_first (cv_first),
        .cv_last  (cv_last),
        .cv_data  (cv_data),
        .cv_weight(cv_weight),
        .cv_end   (cv_end),
        .cv_count (cv_count),
        .cv_cause (cv_cause),
        .cv_resp  (cv_resp),
        .cv_pos   (cv_pos),
        .cv_ready (cv_ready),
        .lane_busy(lane_busy)
    );

    // One chunk as read from the vector file
    typedef struct {
        logic [`LG_FMT_W-1:0]       fmt;
        logic                       half;
        logic [`LG_LANES-1:0]       mask;
        logic [31:0]                scale;
        logic [31:0]                bias;
        logic [`LG_LANE_W-1:0]      lane;
        logic [`LG_JOB_W-1:0]       job;
        logic                       update;
        logic [`LG_USLOT_W-1:0]     uslot;
        logic [`LG_GROUP_W-1:0]     group;
        logic                       first;
        logic                       last;
        logic [31:0]                weight;
        logic                       chunk_end;
        logic [`LG_BAGLEN_W-1:0]    count;
        logic [`LG_EC_W-1:0]        cause;
        logic [1:0]                 resp;
        logic [`LG_POS_W-1:0]       pos;
        logic [`LG_CHUNK_DATA_W-1:0] data;
        logic [`LG_LANE_DATA_W-1:0] expected;
    } chunk_t;

    chunk_t chunks[$];
    chunk_t pending[$];
    longint checked = 0;
    longint errors = 0;
    longint dropped = 0;
    int     ready_percent = 70;
    bit     in_reset = 1'b1;
    int     reset_edges = 0;

    // Compare every chunk that leaves
    always @(posedge clk) begin
        reset_edges <= rst_n ? 0 : reset_edges + 1;
        if (in_reset && reset_edges > 0 && (cv_valid || dl_ready)) begin
            $display("ERROR: cv_valid or dl_ready asserted during reset");
            errors++;
        end
        if (!in_reset && cv_valid && cv_ready) begin
            if (pending.size() == 0) begin
                $display("ERROR: unexpected chunk");
                errors++;
            end else begin
                chunk_t c;
                bit     bad;
                c   = pending.pop_front();
                bad = (cv_lane !== c.lane) || (cv_job !== c.job) || (cv_update !== c.update) ||
                      (cv_uslot !== c.uslot) || (cv_group !== c.group) || (cv_mask !== c.mask) ||
                      (cv_first !== c.first) || (cv_last !== c.last) || (cv_weight !== c.weight) ||
                      (cv_end !== c.chunk_end) || (cv_count !== c.count) || (cv_cause !== c.cause) ||
                      (cv_resp !== c.resp) || (cv_pos !== c.pos);
                if (bad && errors < 20) begin
                    $display("ERROR: chunk %0d fields differ", checked);
                end
                for (int i = 0; i < LANES; i++) begin
                    if (c.mask[i] && cv_data[i*32+:32] !== c.expected[i*32+:32]) begin
                        if (errors < 20) begin
                            $display("ERROR: chunk %0d fmt %0d lane %0d: got %h expected %h", checked, c.fmt,
                                     i, cv_data[i*32+:32], c.expected[i*32+:32]);
                        end
                        bad = 1'b1;
                    end
                end
                if (bad) begin
                    errors++;
                end
                checked++;
            end
        end
    end

    // A lane shows busy exactly while a bag chunk of it is inside, whatever
    // the backpressure, so lg_index never frames it again under a late item
    longint busy_checks = 0;

    always @(negedge clk) begin
        if (rst_n && !in_reset) begin
            logic [`LG_NUM_LANES-1:0] expected_busy;
            expected_busy = '0;
            foreach (pending[i]) begin
                if (!pending[i].update) begin
                    expected_busy[pending[i].lane] = 1'b1;
                end
            end
            if (lane_busy !== expected_busy) begin
                if (errors < 20) begin
                    $display("ERROR: lane_busy %b, chunks inside %b", lane_busy, expected_busy);
                end
                errors++;
            end
            busy_checks++;
        end
    end

    // Backpressure
    always @(negedge clk) begin
        cv_ready <= ($urandom % 100) < ready_percent;
    end

    task automatic drive(input chunk_t c);
        dl_valid  = 1'b1;
        dl_fmt    = c.fmt;
        dl_half   = c.half;
        dl_mask   = c.mask;
        dl_scale  = c.scale;
        dl_bias   = c.bias;
        dl_lane   = c.lane;
        dl_job    = c.job;
        dl_update = c.update;
        dl_uslot  = c.uslot;
        dl_group  = c.group;
        dl_first  = c.first;
        dl_last   = c.last;
        dl_weight = c.weight;
        dl_end    = c.chunk_end;
        dl_count  = c.count;
        dl_cause  = c.cause;
        dl_resp   = c.resp;
        dl_pos    = c.pos;
        dl_data   = c.data;
    endtask

    // Offer chunks until count of them are taken; gap_percent idle cycles
    task automatic send(input int count, input int gap_percent);
        int sent = 0;
        while (sent < count && chunks.size() != 0) begin
            if (($urandom % 100) < gap_percent) begin
                dl_valid = 1'b0;
                dl_data  = {32{$urandom}};
                @(negedge clk);
            end else begin
                drive(chunks[0]);
                @(posedge clk);
                if (dl_ready) begin
                    pending.push_back(chunks.pop_front());
                    sent++;
                end
                @(negedge clk);
                dl_valid = 1'b0;
            end
        end
    endtask

    task automatic drain();
        for (int wait_cycles = 0; wait_cycles < 1000 && pending.size() != 0; wait_cycles++) begin
            @(negedge clk);
        end
    endtask

    task automatic reset_block();
        @(negedge clk);
        rst_n    = 1'b0;
        in_reset = 1'b1;
        dropped += pending.size();
        pending.delete();
        repeat (3) begin
            drive(chunks[0]);
            @(negedge clk);
        end
        dl_valid = 1'b0;
        rst_n    = 1'b1;
        in_reset = 1'b0;
    endtask

    initial begin
        string  path;
        int     fd;
        int     fields;
        int     total;
        int     start_cycle;
        int     burst;
        chunk_t c;

        if (!$value$plusargs("vectors=%s", path)) begin
            $fatal(1, "no +vectors= given");
        end
        fd = $fopen(path, "r");
        if (fd == 0) begin
            $fatal(1, "cannot open %s", path);
        end
        while (!$feof(fd) && chunks.size() < MAX_CHUNKS) begin
            fields = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                             c.fmt, c.half, c.mask, c.scale, c.bias, c.lane, c.job, c.update, c.uslot,
                             c.group, c.first, c.last, c.weight, c.chunk_end, c.count, c.cause, c.resp,
                             c.pos, c.data, c.expected);
            if (fields != 20) begin
                break;
            end
            chunks.push_back(c);
        end
        total = chunks.size();

        // Reset with chunks offered; the first cycle after it offers one too
        reset_block();

        // Full rate: one chunk per cycle with the sink always ready
        ready_percent = 100;
        @(negedge clk);
        burst       = 200;
        start_cycle = $time / 10;
        send(burst, 0);
        drain();
        if (($time / 10 - start_cycle) > burst + 20) begin
            $display("ERROR: %0d chunks took %0d cycles", burst, $time / 10 - start_cycle);
            errors++;
        end

        // Random gaps and backpressure, a reset in mid-traffic
        ready_percent = 60;
        send(2000, 30);
        reset_block();
        ready_percent = 30;
        send(chunks.size(), 10);
        ready_percent = 100;
        drain();

        if (pending.size() != 0) begin
            $display("ERROR: %0d chunks never came out", pending.size());
            errors++;
        end
        if (checked + dropped != total) begin
            $display("ERROR: checked %0d and dropped %0d of %0d", checked, dropped, total);
            errors++;
        end
        $display("lg_convert: %0d chunks checked, lane_busy checked in %0d cycles, %0d errors", checked,
                 busy_checks, errors);
        if (errors != 0 || checked == 0 || busy_checks == 0) begin
            $fatal(1, "FAIL");
        end
        $finish;
    end

endmodule
