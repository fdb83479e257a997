`include "lg_defines.vh"

// Abort progress of lg_index at a small size. Jobs 0 to 3 (queues 0 and 1)
// are admitted at free times and send bags into two staging entries and two
// lanes, and queue 0 is aborted once at a free time. Under the memory, sink
// and output fairness below, ABORT_BOUND cycles after the abort no staging
// entry or bag lane holds work of queue 0, and no job context is read at a
// slot that holds no job, including a slot of queue 0 retired after its
// abort and admitted again.
module lg_index_abort_formal #(
    parameter ENTRY_W      = 4,
    parameter MEMORY_BOUND = 2,
    parameter SINK_BOUND   = 2,
    parameter FREE_BOUND   = 2,
    parameter BANK_BOUND   = 2,
    // Cycles from the abort until a queue 0 lane goes idle, at worst. A read
    // the lane asks for in the abort cycle waits in the request register
    // behind two reads in the memory queue, any of them queue 1's. Each read
    // is at most 2 beats, as 3 indices of 8 bytes or 3 weights of 4 bytes
    // touch two beats at most, so 6 beats are served in order. The first
    // comes in the cycle after the abort and the rest one per MEMORY_BOUND
    // cycles (1 + 5 x 2 = 11). The response register and the block's full
    // flag add 2, the bank the lane returns to may show idle BANK_BOUND - 1
    // cycles late, and busy drops a cycle after that (11 + 2 + 1 + 1 = 15).
    // A staging entry needs no bank and leaves a cycle sooner.
    parameter ABORT_BOUND  = 15
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     abort,
    input wire                     admit,
    input wire [              1:0] admit_job,
    input wire [              3:0] admit_off_word,
    input wire [              5:0] admit_idx_word,
    input wire [              5:0] admit_wgt_word,
    input wire                     admit_idx64,
    input wire [              1:0] admit_pool,
    input wire [              1:0] admit_oob,
    input wire                     retire,
    input wire                     retire_low,
    input wire                     bag_valid,
    input wire [              1:0] bag_job,
    input wire                     bag_low,
    input wire                     mem_ready,
    input wire                     mem_valid,
    input wire [             31:0] mem_small,
    input wire                     mem_error,
    input wire                     lk_ready,
    input wire [              1:0] bank_idle_other,
    input wire                     lane_free_valid,
    input wire                     lane_free_lane
);

    localparam LANES = 2;
    localparam JOBS = 4;
    localparam ENTRIES = 2;
    localparam BLOCKS = 8;
    localparam FIFO_DEPTH = 2;

    integer j;
    integer l;
    genvar g;

    // Admission and retirement. A job's fields are free when it is
    // admitted. Queue 0's jobs may end once lg_index no longer holds the
    // queue after its abort, as lg_queue waits at least that long before
    // the ABORTED records, and a slot may then take a new job. The offset
    // base lets a bag's pair straddle a beat, and the index and weight
    // bases let a bag cross a 256-byte block. Tables have 4 rows, so free
    // indices are often out of bounds.
    reg  [    JOBS-1:0] job_valid;
    wire                jctx_valid = rst_n && admit && !job_valid[admit_job];
    wire                retire_now;
    wire [         1:0] retire_job = {1'b0, retire_low};
    reg  [`LG_XI_W-1:0] jctx_info;

    always @(*) begin
        jctx_info                              = {`LG_XI_W{1'b0}};
        jctx_info[`LG_XI_IDX_BASE+:`LG_ADDR_W] = {54'd2, admit_idx_word, 4'b0000};
        jctx_info[`LG_XI_OFF_BASE+:`LG_ADDR_W] = {58'd1, admit_off_word, 2'b00};
        jctx_info[`LG_XI_WGT_BASE+:`LG_ADDR_W] = {54'd3, admit_wgt_word, 4'b0000};
        jctx_info[`LG_XI_PAD+:64]              = {64{1'b1}};
        jctx_info[`LG_XI_NUM_IDX+:32]          = 32'd16;
        jctx_info[`LG_XI_TBL_ROWS+:`LG_ROWS_W] = 33'd4;
        jctx_info[`LG_XI_TBL_DIM+:`LG_DIM_W]   = 11'd64;
        jctx_info[`LG_XI_IDX64]                = admit_idx64;
        jctx_info[`LG_XI_POOL+:2]              = admit_pool;
        jctx_info[`LG_XI_OOB+:2]               = admit_oob;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            job_valid <= {JOBS{1'b0}};
        end else begin
            if (jctx_valid) job_valid[admit_job] <= 1'b1;
            if (retire_now) job_valid[retire_job] <= 1'b0;
        end
    end

    // Abort of queue 0, once
    reg aborted;
    wire abort_now = rst_n && abort && !aborted;
    wire [`LG_NUM_QUEUES-1:0] abort_mask = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1};

    // Stream reads answered from a two-deep queue
    reg [`LG_SR_TAG_W-1:0] fifo_tag  [0:FIFO_DEPTH-1];
    reg [             2:0] fifo_beats[0:FIFO_DEPTH-1];
    reg [             1:0] fifo_count;
    reg [             2:0] beat_count;

    wire fifo_full = fifo_count == FIFO_DEPTH;
    wire fifo_empty = fifo_count == 2'd0;
    wire sr_valid = mem_valid && !fifo_empty;
    wire sr_last = beat_count == fifo_beats[0] - 3'd1;

    reg [`LG_DATA_W-1:0] sr_data;

    always @(*) begin
        for (j = 0; j < 16; j = j + 1) sr_data[j*32+:32] = {30'd0, mem_small[j*2+:2]};
    end

    wire [`LG_NUM_QUEUES-1:0] index_q_busy;
    wire bag_ready;
    wire si_req_valid;
    wire [`LG_BEATS_W-1:0] si_req_beats;
    wire [`LG_SR_TAG_W-1:0] si_req_tag;
    wire lk_valid;
    wire [`LG_BAG_W-1:0] bag_num = {{(`LG_BAG_W - 1) {1'b0}}, bag_low};
    wire si_req_ready = mem_ready && !fifo_full;
    wire [2*LANES-1:0] lane_bank_idle;

    lg_index #(
        .NUM_JOBS   (JOBS),
        .JOB_W      (2),
        .NUM_ENTRIES(ENTRIES),
        .ENTRY_W    (ENTRY_W),
        .NUM_LANES  (LANES),
        .LANE_W     (1),
        .NUM_BLOCKS (BLOCKS),
        .BLK_W      (5)
    ) u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_now),
        .abort_mask     (abort_mask),
        .index_q_busy   (index_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (admit_job),
        .jctx_info      (jctx_info),
        .job_valid      (job_valid),
        .bag_valid      (bag_valid),
        .bag_ready      (bag_ready),
        .bag_job        (bag_job),
        .bag_num        (bag_num),
        .q_frame_en     ({`LG_NUM_QUEUES{1'b1}}),
        .unstage_valid  (1'b0),
        .unstage_queue  ({`LG_QUEUE_W{1'b0}}),
        .si_req_valid   (si_req_valid),
        .si_req_ready   (si_req_ready),
        .si_req_addr    (),
        .si_req_beats   (si_req_beats),
        .si_req_tag     (si_req_tag),
        .si_req_queue   (),
        .sr_valid       (sr_valid),
        .sr_client      (`LG_SR_INDEX),
        .sr_tag         (fifo_tag[0]),
        .sr_data        (sr_data),
        .sr_resp        ({mem_error, 1'b0}),
        .sr_last        (sr_last),
        .lk_valid       (lk_valid),
        .lk_ready       (lk_ready),
        .lk_job         (),
        .lk_lane        (),
        .lk_bank        (),
        .lk_slot        (),
        .lk_table       (),
        .lk_gen_slot    (),
        .lk_row         (),
        .lk_beats       (),
        .win_valid      (),
        .win_lane       (),
        .win_slot       (),
        .win_end        (),
        .win_weight     (),
        .win_offset     (),
        .win_count      (),
        .win_cause      (),
        .win_resp       (),
        .win_pos        (),
        .frm_valid      (),
        .frm_lane       (),
        .frm_job        (),
        .frm_bag        (),
        .frm_bank       (),
        .win_retire     (2'b00),
        .lane_stop      (2'b00),
        .lane_bank_idle (lane_bank_idle),
        .lane_free_valid(lane_free_valid),
        .lane_free_lane (lane_free_lane)
    );

    // Reset in the first cycle only
    reg reset_seen = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) reset_seen <= 1'b1;
    end

    always @(*) begin
        if (!reset_seen) assume (!rst_n);
        if (reset_seen) assume (rst_n);
    end

    // Memory queue
    wire request_take = si_req_valid && si_req_ready;
    wire response_done = sr_valid && sr_last;

    always @(posedge clk) begin
        if (!rst_n) begin
            fifo_count <= 2'd0;
            beat_count <= 3'd0;
        end else begin
            fifo_count <= fifo_count + {1'b0, request_take} - {1'b0, response_done};
            if (response_done) beat_count <= 3'd0;
            else if (sr_valid) beat_count <= beat_count + 3'd1;
            if (response_done) begin
                fifo_tag[0]   <= fifo_tag[1];
                fifo_beats[0] <= fifo_beats[1];
            end
            if (request_take) begin
                if (fifo_count == 2'd0 || (fifo_count == 2'd1 && response_done)) begin
                    fifo_tag[0]   <= si_req_tag;
                    fifo_beats[0] <= si_req_beats[2:0];
                end else begin
                    fifo_tag[1]   <= si_req_tag;
                    fifo_beats[1] <= si_req_beats[2:0];
                end
            end
        end
    end

    // Bank flags. The lane's current bank shows busy, and the bank it
    // returns to goes idle within BANK_BOUND cycles.
    reg [7:0] bank_wait[0:LANES-1];

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_bank
            wire current = u_dut.lane_bank[g];

            assign lane_bank_idle[2*g]   = current ? bank_idle_other[g] : 1'b0;
            assign lane_bank_idle[2*g+1] = current ? 1'b0 : bank_idle_other[g];

            always @(posedge clk) begin
                if (!rst_n || u_dut.lane_frame[g] || bank_idle_other[g]) bank_wait[g] <= 8'd0;
                else if (bank_wait[g] != 8'hff) bank_wait[g] <= bank_wait[g] + 8'd1;
            end

            always @(*) begin
                if (reset_seen && bank_wait[g] >= BANK_BOUND - 1) assume (bank_idle_other[g]);
            end
        end
    endgenerate

    // Waits behind the fairness rules
    reg [7:0] ready_wait;
    reg [7:0] beat_wait;
    reg [7:0] sink_wait;

    always @(posedge clk) begin
        if (!rst_n) begin
            ready_wait <= 8'd0;
            beat_wait  <= 8'd0;
            sink_wait  <= 8'd0;
        end else begin
            ready_wait <= (si_req_valid && !si_req_ready && !fifo_full) ? ready_wait + 8'd1 : 8'd0;
            beat_wait  <= (!fifo_empty && !sr_valid) ? beat_wait + 8'd1 : 8'd0;
            sink_wait  <= (lk_valid && !lk_ready) ? sink_wait + 8'd1 : 8'd0;
        end
    end

    // Lanes whose bag has ended or stopped wait for lg_output to free them
    reg [LANES-1:0] free_due;
    reg [      7:0] free_wait[0:LANES-1];

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_free
            wire waiting = u_dut.g_lane[g].u_lane.busy_reg && !u_dut.g_lane[g].u_lane.freed_reg &&
                (u_dut.g_lane[g].u_lane.ended_reg || u_dut.g_lane[g].u_lane.stopped_reg);

            always @(posedge clk) begin
                if (!rst_n || !waiting) free_wait[g] <= 8'd0;
                else if (free_wait[g] != 8'hff) free_wait[g] <= free_wait[g] + 8'd1;
            end

            always @(*) free_due[g] = waiting && free_wait[g] >= FREE_BOUND - 1;
        end
    endgenerate

    // What lg_queue, the stream reader, the tracker and lg_output promise.
    // Only admitted jobs are granted bags, and queue 0 is granted nothing
    // after the cycle of its abort. The reader
    // takes a request within MEMORY_BOUND cycles while it has room and sends
    // each beat within MEMORY_BOUND cycles. The tracker takes a lookup within
    // SINK_BOUND cycles, and lg_output frees a lane within FREE_BOUND cycles
    // of its bag ending or stopping.
    always @(*) begin
        if (reset_seen) begin
            if (bag_valid) assume (job_valid[bag_job]);
            if (bag_valid && aborted) assume (bag_job[1] == 1'b1);
            if (ready_wait >= MEMORY_BOUND - 1 && si_req_valid && !fifo_full) assume (mem_ready);
            if (beat_wait >= MEMORY_BOUND - 1 && !fifo_empty) assume (mem_valid);
            if (sink_wait >= SINK_BOUND - 1 && lk_valid) assume (lk_ready);
            if (|free_due) assume (lane_free_valid && free_due[lane_free_lane]);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) aborted <= 1'b0;
        else if (abort_now) aborted <= 1'b1;
    end

    assign retire_now = rst_n && retire && aborted && !index_q_busy[0] && job_valid[retire_job];

    reg [1:0] retired;

    always @(posedge clk) begin
        if (!rst_n) retired <= 2'b00;
        else if (retire_now) retired[retire_low] <= 1'b1;
    end

    // Cycles since the abort
    reg [7:0] since;

    always @(posedge clk) begin
        if (!rst_n || !aborted) since <= 8'd0;
        else if (since != 8'hff) since <= since + 8'd1;
    end

    // Entries and lanes caught by the abort, from the abort until they leave
    reg [ENTRIES-1:0] entry_held;
    reg [        7:0] entry_age [0:ENTRIES-1];
    reg [  LANES-1:0] lane_held;
    reg [        7:0] lane_age  [0:LANES-1];

    generate
        for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry_age
            wire queue_zero = u_dut.u_stage.job_reg[g][1] == 1'b0;
            wire granted = u_dut.u_stage.alloc && u_dut.u_stage.free_entry == g;

            always @(posedge clk) begin
                if (!rst_n || !u_dut.u_stage.valid_reg[g] && !(abort_now && granted && bag_job[1] == 1'b0)) begin
                    entry_held[g] <= 1'b0;
                    entry_age[g]  <= 8'd0;
                end else if (entry_held[g]) begin
                    if (entry_age[g] != 8'hff) entry_age[g] <= entry_age[g] + 8'd1;
                end else if (abort_now && (u_dut.u_stage.valid_reg[g] && queue_zero ||
                                           granted && bag_job[1] == 1'b0)) begin
                    entry_held[g] <= 1'b1;
                    entry_age[g]  <= 8'd0;
                end
            end
        end

        for (g = 0; g < LANES; g = g + 1) begin : g_lane_age
            always @(posedge clk) begin
                if (!rst_n || !u_dut.lane_busy[g]) begin
                    lane_held[g] <= 1'b0;
                    lane_age[g]  <= 8'd0;
                end else if (lane_held[g]) begin
                    if (lane_age[g] != 8'hff) lane_age[g] <= lane_age[g] + 8'd1;
                end else if (abort_now && u_dut.lane_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W] == 0) begin
                    lane_held[g] <= 1'b1;
                    lane_age[g]  <= 8'd0;
                end
            end
        end
    endgenerate

    // Progress
    always @(*) begin
        if (reset_seen) begin
            if (aborted && since >= ABORT_BOUND) assert (!index_q_busy[0]);
            for (j = 0; j < ENTRIES; j = j + 1) begin
                if (entry_held[j]) assert (entry_age[j] < ABORT_BOUND);
            end
            for (l = 0; l < LANES; l = l + 1) begin
                if (lane_held[l]) assert (lane_age[l] < ABORT_BOUND);
            end
        end
    end

    // Context reads at admitted slots only
    always @(*) begin
        if (reset_seen) begin
            if (u_dut.u_stage.u_grant_ctx.rd_valid) assert (job_valid[u_dut.u_stage.u_grant_ctx.rd_job]);
            if (u_dut.u_stage.u_prep_ctx.rd_valid) assert (job_valid[u_dut.u_stage.u_prep_ctx.rd_job]);
            if (u_dut.u_frame.u_frame_ctx.rd_valid) assert (job_valid[u_dut.u_frame.u_frame_ctx.rd_job]);
        end
    end

    // Reachability
    wire read_pending = |(~u_dut.u_blocks.iempty_reg & ~u_dut.u_blocks.ifull_reg);

    always @(*) begin
        if (reset_seen) begin
            cover (abort_now && u_dut.lane_q_mask[0] && read_pending);
            cover (abort_now && u_dut.u_stage.valid_reg != 0 && u_dut.lane_busy != 0);
            cover (aborted && since == 8'd4 && index_q_busy[0]);
            cover (jctx_valid && !admit_job[1] && retired[admit_job[0]] && u_dut.lane_busy != 0);
        end
    end

endmodule
