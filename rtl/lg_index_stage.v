`include "lg_defines.vh"

// Staging pool of granted bags. An entry reads the bag's two offsets, checks
// them, works out where the bag's indices and weights lie and prefetches the
// first 256-byte block of each, so a lane that takes the bag can issue at
// once. Bags of one queue are offered for framing in grant order, and an
// aborted entry stays allocated until every read it issued has returned.
module lg_index_stage #(
    parameter NUM_JOBS    = `LG_NUM_JOBS,
    parameter JOB_W       = `LG_JOB_W,
    parameter NUM_ENTRIES = 16,
    parameter ENTRY_W     = 4,
    parameter NUM_BLOCKS  = 32,
    parameter BLK_W       = 5
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  abort_valid,
    input  wire [            `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire                                  unstage_valid,
    input  wire [               `LG_QUEUE_W-1:0] unstage_queue,
    input  wire                                  jctx_valid,
    input  wire [                     JOB_W-1:0] jctx_job,
    input  wire [                `LG_ADDR_W-1:0] jctx_off_base,
    input  wire [                `LG_ADDR_W-1:0] jctx_idx_base,
    input  wire [                `LG_ADDR_W-1:0] jctx_wgt_base,
    input  wire [                          31:0] jctx_num_idx,
    input  wire                                  jctx_idx64,
    input  wire [                           1:0] jctx_pool,
    input  wire [                  NUM_JOBS-1:0] job_valid,
    input  wire [            `LG_NUM_QUEUES-1:0] q_frame_en,
    output wire [            `LG_NUM_QUEUES-1:0] stage_q_busy,
    input  wire                                  bag_valid,
    output wire                                  bag_ready,
    input  wire [                     JOB_W-1:0] bag_job,
    input  wire [                 `LG_BAG_W-1:0] bag_num,
    input  wire [                     BLK_W-1:0] alloc_iblk,
    input  wire [                     BLK_W-1:0] alloc_wblk,
    input  wire [                NUM_BLOCKS-1:0] iblk_empty,
    input  wire [                NUM_BLOCKS-1:0] iblk_full,
    input  wire [                NUM_BLOCKS-1:0] wblk_empty,
    input  wire [                NUM_BLOCKS-1:0] wblk_full,
    output wire [                NUM_BLOCKS-1:0] release_iblk,
    output wire [                NUM_BLOCKS-1:0] release_wblk,
    output wire [               NUM_ENTRIES-1:0] req_valid,
    output wire [NUM_ENTRIES*(`LG_ADDR_W-6)-1:0] req_beat,
    output wire [             NUM_ENTRIES*2-1:0] req_len,
    output wire [               NUM_ENTRIES-1:0] req_off,
    output wire [               NUM_ENTRIES-1:0] req_part,
    output wire [               NUM_ENTRIES-1:0] req_wgt,
    output wire [         NUM_ENTRIES*BLK_W-1:0] req_blk,
    output wire [   NUM_ENTRIES*`LG_QUEUE_W-1:0] req_queue,
    input  wire [               NUM_ENTRIES-1:0] req_take,
    input  wire                                  off_valid,
    input  wire [                   ENTRY_W-1:0] off_entry,
    input  wire                                  off_part,
    input  wire [                `LG_DATA_W-1:0] off_data,
    input  wire [                           1:0] off_resp,
    output wire                                  frame_avail,
    output wire [                   ENTRY_W-1:0] frame_entry,
    output wire [                     JOB_W-1:0] frame_job,
    input  wire [                   ENTRY_W-1:0] sel_entry,
    output wire                                  sel_dead,
    output wire [                 `LG_BAG_W-1:0] sel_bag,
    output wire [                `LG_ADDR_W-1:0] sel_ia,
    output wire [                `LG_ADDR_W-1:0] sel_wa,
    output wire [                          11:0] sel_irl,
    output wire [                           1:0] sel_ilb,
    output wire [                          11:0] sel_wrl,
    output wire [                           1:0] sel_wlb,
    output wire [              `LG_BAGLEN_W-1:0] sel_count,
    output wire [                  `LG_EC_W-1:0] sel_cause,
    output wire [                           1:0] sel_resp,
    output wire [                     BLK_W-1:0] sel_iblk,
    output wire [                     BLK_W-1:0] sel_wblk,
    input  wire                                  frame_done
);

    localparam BEAT_W = `LG_ADDR_W - 6;
    localparam [31:0] QUEUE_CAP = `LG_STAGE_PER_QUEUE;

    localparam [2:0] ES_ADDRESS = 3'd0;
    localparam [2:0] ES_OFFSETS = 3'd1;
    localparam [2:0] ES_PREP = 3'd2;
    localparam [2:0] ES_PREPPING = 3'd3;
    localparam [2:0] ES_STAGED = 3'd4;

    // Entry state
    reg     [ NUM_ENTRIES-1:0] valid_reg;
    reg     [ NUM_ENTRIES-1:0] dead_reg;
    reg     [             2:0] state_reg     [0:NUM_ENTRIES-1];
    reg     [       JOB_W-1:0] job_reg       [0:NUM_ENTRIES-1];
    reg     [   `LG_BAG_W-1:0] bag_reg       [0:NUM_ENTRIES-1];
    reg     [ NUM_ENTRIES-1:0] idx64_reg;
    reg     [ NUM_ENTRIES-1:0] wsum_reg;
    reg     [      BEAT_W-1:0] off_beat_reg  [0:NUM_ENTRIES-1];
    reg     [             3:0] off_lo_reg    [0:NUM_ENTRIES-1];
    reg     [ NUM_ENTRIES-1:0] split_reg;
    reg     [             1:0] todo_reg      [0:NUM_ENTRIES-1];
    reg     [             1:0] pend_reg      [0:NUM_ENTRIES-1];
    reg     [            31:0] first_reg     [0:NUM_ENTRIES-1];
    reg     [            31:0] last_reg      [0:NUM_ENTRIES-1];
    reg     [ NUM_ENTRIES-1:0] first_bad_reg;
    reg     [ NUM_ENTRIES-1:0] last_bad_reg;
    reg     [ NUM_ENTRIES-1:0] err0_reg;
    reg     [ NUM_ENTRIES-1:0] err1_reg;
    reg     [             1:0] resp0_reg     [0:NUM_ENTRIES-1];
    reg     [             1:0] resp1_reg     [0:NUM_ENTRIES-1];
    reg     [  `LG_ADDR_W-1:0] ia_reg        [0:NUM_ENTRIES-1];
    reg     [  `LG_ADDR_W-1:0] wa_reg        [0:NUM_ENTRIES-1];
    reg     [            11:0] irl_reg       [0:NUM_ENTRIES-1];
    reg     [             1:0] ilb_reg       [0:NUM_ENTRIES-1];
    reg     [            11:0] wrl_reg       [0:NUM_ENTRIES-1];
    reg     [             1:0] wlb_reg       [0:NUM_ENTRIES-1];
    reg     [`LG_BAGLEN_W-1:0] count_reg     [0:NUM_ENTRIES-1];
    reg     [    `LG_EC_W-1:0] cause_reg     [0:NUM_ENTRIES-1];
    reg     [             1:0] resp_reg      [0:NUM_ENTRIES-1];
    reg     [       BLK_W-1:0] iblk_reg      [0:NUM_ENTRIES-1];
    reg     [       BLK_W-1:0] wblk_reg      [0:NUM_ENTRIES-1];

    // older_reg[j][k] is set when entry j was granted before entry k
    reg     [ NUM_ENTRIES-1:0] older_reg     [0:NUM_ENTRIES-1];

    integer                    e;
    integer                    j;
    genvar g;

    // Free entry
    reg [ENTRY_W-1:0] free_entry;
    always @(*) begin
        free_entry = {ENTRY_W{1'b0}};
        for (e = NUM_ENTRIES - 1; e >= 0; e = e - 1) begin
            if (!valid_reg[e]) begin
                free_entry = e[ENTRY_W-1:0];
            end
        end
    end

    // Entries held per queue. One queue holds at most QUEUE_CAP live entries,
    // and a paused queue gives its entries back, so the pool always has room
    // for the running queues. Dropped entries that still wait for their
    // reads are not counted, because lg_queue no longer counts them either.
    // The flag is registered and counts entries leaving this cycle as held,
    // which only delays a grant by one cycle.
    reg  [`LG_NUM_QUEUES-1:0] queue_full_reg;
    wire [   `LG_QUEUE_W-1:0] bag_queue = bag_job[JOB_W-1:1];

    assign bag_ready = rst_n && !(&valid_reg) && !queue_full_reg[bag_queue];
    wire             alloc = bag_valid && bag_ready;

    reg  [ENTRY_W:0] held_count                     [0:`LG_NUM_QUEUES-1];
    always @(*) begin
        for (j = 0; j < `LG_NUM_QUEUES; j = j + 1) begin
            held_count[j] = {{ENTRY_W{1'b0}}, alloc && (bag_queue == j[`LG_QUEUE_W-1:0])};
            for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
                held_count[j] = held_count[j] +
                    {{ENTRY_W{1'b0}}, valid_reg[e] && !dead_reg[e] && (job_reg[e][JOB_W-1:1] == j[`LG_QUEUE_W-1:0])};
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            queue_full_reg <= {`LG_NUM_QUEUES{1'b0}};
        end else begin
            for (j = 0; j < `LG_NUM_QUEUES; j = j + 1) begin
                queue_full_reg[j] <= ({{(31 - ENTRY_W) {1'b0}}, held_count[j]} >= QUEUE_CAP);
            end
        end
    end

    wire                 grant_dead = abort_valid && abort_mask[bag_job[JOB_W-1:1]];

    // Offsets address, one cycle after the grant
    reg                  address_valid_reg;
    reg  [  ENTRY_W-1:0] address_entry_reg;
    reg  [    JOB_W-1:0] address_job_reg;
    reg  [`LG_BAG_W-1:0] address_bag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            address_valid_reg <= 1'b0;
        end else begin
            address_valid_reg <= alloc;
        end
    end

    always @(posedge clk) begin
        if (alloc) begin
            address_entry_reg <= free_entry;
            address_job_reg   <= bag_job;
            address_bag_reg   <= bag_num;
        end
    end

    // Job contexts. The grant read takes the offsets array and the index
    // width one cycle after the grant, and the preparation read takes the
    // index and weight arrays and the index count.
    localparam GRANT_W = `LG_ADDR_W + 1 + 2;
    localparam PREP_W = 2 * `LG_ADDR_W + 32;

    wire [GRANT_W-1:0] grant_select;
    wire [ PREP_W-1:0] prep_select;
    // The context checker samples the first edge before reset has cleared
    // the valid flags, so every read valid is also qualified by rst_n
    wire               grant_read = rst_n && address_valid_reg && !dead_reg[address_entry_reg];

    lg_job_ctx #(
        .WIDTH   (GRANT_W),
        .READS   (1),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_grant_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  ({jctx_off_base, jctx_idx64, jctx_pool}),
        .rd_valid (grant_read),
        .rd_job   (address_job_reg),
        .rd_data  (grant_select)
    );

    wire [`LG_ADDR_W-1:0] grant_off_base;
    wire                  grant_idx64;
    wire [           1:0] grant_pool;
    assign {grant_off_base, grant_idx64, grant_pool} = grant_select;
    wire [ `LG_ADDR_W-1:0] grant_scaled = grant_idx64 ? {29'd0, address_bag_reg, 3'd0} : {30'd0, address_bag_reg, 2'd0};
    /* verilator lint_off UNUSEDSIGNAL */
    // The offsets array is at least 4-byte aligned
    wire [`LG_ADDR_W-1:0] grant_off_addr = grant_off_base + grant_scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    wire grant_split = grant_idx64 ? (&grant_off_addr[5:3]) : (&grant_off_addr[5:2]);

    // Offsets response
    wire [3:0] off_lo0 = off_lo_reg[off_entry];
    wire off_idx64 = idx64_reg[off_entry];
    wire [3:0] off_lo1 = off_lo0 + (off_idx64 ? 4'd2 : 4'd1);
    wire [63:0] off_word0 = off_data[off_lo0[3:1]*64+:64];
    wire [63:0] off_word1 = off_data[off_lo1[3:1]*64+:64];
    wire [31:0] off_half0 = off_data[off_lo0*32+:32];
    wire [31:0] off_half1 = off_data[off_lo1*32+:32];
    wire [31:0] off_value0 = off_idx64 ? off_word0[31:0] : off_half0;
    wire [31:0] off_value1 = off_idx64 ? off_word1[31:0] : off_half1;
    wire off_bad0 = off_idx64 ? (|off_word0[63:32]) : off_half0[31];
    wire off_bad1 = off_idx64 ? (|off_word1[63:32]) : off_half1[31];
    wire off_error = off_resp[1];

    // Entry requests
    wire [NUM_ENTRIES-1:0] take_off0;
    wire [NUM_ENTRIES-1:0] take_off1;
    wire [NUM_ENTRIES-1:0] dead_free;

    generate
        for (g = 0; g < NUM_ENTRIES; g = g + 1) begin : g_req
            wire live = valid_reg[g] && !dead_reg[g];
            wire want_off0 = live && (state_reg[g] == ES_OFFSETS) && todo_reg[g][0];
            wire want_off1 = live && (state_reg[g] == ES_OFFSETS) && todo_reg[g][1];
            wire fetchable = live && (state_reg[g] == ES_STAGED) && (cause_reg[g] == `LG_EC_NONE) &&
                (count_reg[g] != {`LG_BAGLEN_W{1'b0}});
            wire want_idx = fetchable && iblk_empty[iblk_reg[g]];
            wire want_wgt = fetchable && wsum_reg[g] && wblk_empty[wblk_reg[g]];
            wire [1:0] idx_last = (irl_reg[g] == 12'd0) ? ilb_reg[g] : 2'd3;
            wire [1:0] wgt_last = (wrl_reg[g] == 12'd0) ? wlb_reg[g] : 2'd3;
            wire [BEAT_W-1:0] off_beat1 = off_beat_reg[g] + 1'b1;

            assign req_valid[g] = want_off0 || want_off1 || want_idx || want_wgt;
            assign req_off[g] = want_off0 || want_off1;
            assign req_part[g] = !want_off0;
            assign req_wgt[g] = !want_off0 && !want_off1 && !want_idx;
            assign req_beat[g*BEAT_W+:BEAT_W] = want_off0 ? off_beat_reg[g] :
                want_off1 ? off_beat1 :
                want_idx ? ia_reg[g][`LG_ADDR_W-1:6] : wa_reg[g][`LG_ADDR_W-1:6];
            assign req_len[g*2+:2] = (want_off0 || want_off1) ? 2'd0 :
                want_idx ? (idx_last - ia_reg[g][7:6]) : (wgt_last - wa_reg[g][7:6]);
            assign req_blk[g*BLK_W+:BLK_W] = want_idx ? iblk_reg[g] : wblk_reg[g];
            assign req_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W] = job_reg[g][JOB_W-1:1];
            assign take_off0[g] = req_take[g] && want_off0;
            assign take_off1[g] = req_take[g] && !want_off0 && want_off1;

            // Aborted entry leaves once nothing it asked for is in flight
            assign dead_free[g] = valid_reg[g] && dead_reg[g] && (pend_reg[g] == 2'd0) &&
                (state_reg[g] != ES_ADDRESS) && (state_reg[g] != ES_PREPPING) && (iblk_empty[iblk_reg[g]] || iblk_full[iblk_reg[g]]) &&
                (wblk_empty[wblk_reg[g]] || wblk_full[wblk_reg[g]]);
        end
    endgenerate

    // Released blocks
    reg [NUM_BLOCKS-1:0] release_iblk_mask;
    reg [NUM_BLOCKS-1:0] release_wblk_mask;
    always @(*) begin
        release_iblk_mask = {NUM_BLOCKS{1'b0}};
        release_wblk_mask = {NUM_BLOCKS{1'b0}};
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            if (dead_free[e]) begin
                release_iblk_mask[iblk_reg[e]] = 1'b1;
                release_wblk_mask[wblk_reg[e]] = 1'b1;
            end
        end
    end
    assign release_iblk = release_iblk_mask;
    assign release_wblk = release_wblk_mask;

    // Preparation select
    reg               prep_pick_valid;
    reg [ENTRY_W-1:0] prep_pick;
    always @(*) begin
        prep_pick_valid = 1'b0;
        prep_pick       = {ENTRY_W{1'b0}};
        for (e = NUM_ENTRIES - 1; e >= 0; e = e - 1) begin
            if (valid_reg[e] && !dead_reg[e] && (state_reg[e] == ES_PREP)) begin
                prep_pick_valid = 1'b1;
                prep_pick       = e[ENTRY_W-1:0];
            end
        end
    end

    wire [JOB_W-1:0] prep_job = job_reg[prep_pick];

    wire             prep_read = rst_n && prep_pick_valid;

    lg_job_ctx #(
        .WIDTH   (PREP_W),
        .READS   (1),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_prep_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  ({jctx_idx_base, jctx_wgt_base, jctx_num_idx}),
        .rd_valid (prep_read),
        .rd_job   (prep_job),
        .rd_data  (prep_select)
    );

    // Preparation stage 1
    reg                  p1_valid_reg;
    reg [   ENTRY_W-1:0] p1_entry_reg;
    reg [          31:0] p1_first_reg;
    reg [          31:0] p1_last_reg;
    reg                  p1_bad_reg;
    reg                  p1_err_reg;
    reg [           1:0] p1_resp_reg;
    reg [`LG_ADDR_W-1:0] p1_idx_base_reg;
    reg [`LG_ADDR_W-1:0] p1_wgt_base_reg;
    reg [          31:0] p1_num_reg;
    reg                  p1_idx64_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            p1_valid_reg <= 1'b0;
        end else begin
            p1_valid_reg <= prep_pick_valid;
        end
    end

    always @(posedge clk) begin
        if (prep_pick_valid) begin
            p1_entry_reg    <= prep_pick;
            p1_first_reg    <= first_reg[prep_pick];
            p1_last_reg     <= last_reg[prep_pick];
            p1_bad_reg      <= first_bad_reg[prep_pick] || last_bad_reg[prep_pick];
            p1_err_reg      <= err0_reg[prep_pick] || err1_reg[prep_pick];
            p1_resp_reg     <= err0_reg[prep_pick] ? resp0_reg[prep_pick] : resp1_reg[prep_pick];
            p1_idx_base_reg <= prep_select[PREP_W-1-:`LG_ADDR_W];
            p1_wgt_base_reg <= prep_select[32+:`LG_ADDR_W];
            p1_num_reg      <= prep_select[31:0];
            p1_idx64_reg    <= idx64_reg[prep_pick];
        end
    end

    // Offset checks and block addresses
    wire [32:0] p1_length = {1'b0, p1_last_reg} - {1'b0, p1_first_reg};
    wire p1_malformed = p1_bad_reg || p1_length[32] || (p1_last_reg > p1_num_reg) || (|p1_length[31:16]);
    wire [`LG_ADDR_W-1:0] p1_idx_scaled = p1_idx64_reg ? {29'd0, p1_first_reg, 3'd0} : {30'd0, p1_first_reg, 2'd0};
    wire [`LG_ADDR_W-1:0] p1_ia = p1_idx_base_reg + p1_idx_scaled;
    wire [`LG_ADDR_W-1:0] p1_wa = p1_wgt_base_reg + {30'd0, p1_first_reg, 2'd0};

    // Preparation stage 2
    reg p2_valid_reg;
    reg [ENTRY_W-1:0] p2_entry_reg;
    reg [`LG_ADDR_W-1:0] p2_ia_reg;
    reg [`LG_ADDR_W-1:0] p2_wa_reg;
    reg [`LG_BAGLEN_W-1:0] p2_count_reg;
    reg [`LG_EC_W-1:0] p2_cause_reg;
    reg [1:0] p2_resp_reg;
    reg p2_idx64_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            p2_valid_reg <= 1'b0;
        end else begin
            p2_valid_reg <= p1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (p1_valid_reg) begin
            p2_entry_reg <= p1_entry_reg;
            p2_ia_reg    <= p1_ia;
            p2_wa_reg    <= p1_wa;
            p2_idx64_reg <= p1_idx64_reg;
            p2_resp_reg  <= p1_err_reg ? p1_resp_reg : 2'd0;
            if (p1_err_reg) begin
                p2_cause_reg <= `LG_EC_INDEX_READ;
                p2_count_reg <= {`LG_BAGLEN_W{1'b0}};
            end else if (p1_malformed) begin
                p2_cause_reg <= `LG_EC_MALFORMED;
                p2_count_reg <= {`LG_BAGLEN_W{1'b0}};
            end else begin
                p2_cause_reg <= `LG_EC_NONE;
                p2_count_reg <= p1_length[`LG_BAGLEN_W-1:0];
            end
        end
    end

    // Last index and weight relative to the first block
    wire [`LG_BAGLEN_W-1:0] p2_count_m1 = p2_count_reg - 1'b1;
    wire [19:0] p2_idx_span = p2_idx64_reg ? {p2_count_m1, 3'd0} : {1'b0, p2_count_m1, 2'd0};
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 5:0 are the byte within the beat
    wire [19:0] p2_idx_rel = {12'd0, p2_ia_reg[7:0]} + p2_idx_span;
    wire [19:0] p2_wgt_rel = {12'd0, p2_wa_reg[7:0]} + {1'b0, p2_count_m1, 2'd0};
    /* verilator lint_on UNUSEDSIGNAL */

    // Framing choice: oldest staged bag of an enabled queue that is first of its queue
    reg [NUM_ENTRIES-1:0] older_col[0:NUM_ENTRIES-1];
    reg [NUM_ENTRIES-1:0] eligible;
    reg [NUM_ENTRIES-1:0] oldest;
    always @(*) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            older_col[e] = {NUM_ENTRIES{1'b0}};
            for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
                older_col[e][j] = valid_reg[j] && older_reg[j][e];
            end
        end
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            eligible[e] = valid_reg[e] && !dead_reg[e] && (state_reg[e] == ES_STAGED) &&
                q_frame_en[job_reg[e][JOB_W-1:1]];
            for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
                if (older_col[e][j] && !dead_reg[j] && (job_reg[j][JOB_W-1:1] == job_reg[e][JOB_W-1:1])) begin
                    eligible[e] = 1'b0;
                end
            end
        end
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            oldest[e] = eligible[e] && !(|(eligible & older_col[e]));
        end
    end

    reg [ENTRY_W-1:0] oldest_entry;
    always @(*) begin
        oldest_entry = {ENTRY_W{1'b0}};
        for (e = NUM_ENTRIES - 1; e >= 0; e = e - 1) begin
            if (oldest[e]) begin
                oldest_entry = e[ENTRY_W-1:0];
            end
        end
    end

    assign frame_avail = |oldest;
    assign frame_entry = oldest_entry;
    assign frame_job   = job_reg[oldest_entry];

    // Selected entry for the framing lane
    assign sel_dead    = dead_reg[sel_entry];
    assign sel_bag     = bag_reg[sel_entry];
    assign sel_ia      = ia_reg[sel_entry];
    assign sel_wa      = wa_reg[sel_entry];
    assign sel_irl     = irl_reg[sel_entry];
    assign sel_ilb     = ilb_reg[sel_entry];
    assign sel_wrl     = wrl_reg[sel_entry];
    assign sel_wlb     = wlb_reg[sel_entry];
    assign sel_count   = count_reg[sel_entry];
    assign sel_cause   = cause_reg[sel_entry];
    assign sel_resp    = resp_reg[sel_entry];
    assign sel_iblk    = iblk_reg[sel_entry];
    assign sel_wblk    = wblk_reg[sel_entry];

    // Queues held
    reg [`LG_NUM_QUEUES-1:0] busy_mask;
    always @(*) begin
        busy_mask = {`LG_NUM_QUEUES{1'b0}};
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            if (valid_reg[e]) begin
                busy_mask[job_reg[e][JOB_W-1:1]] = 1'b1;
            end
        end
    end
    assign stage_q_busy = busy_mask;

    // Control state
    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {NUM_ENTRIES{1'b0}};
            dead_reg  <= {NUM_ENTRIES{1'b0}};
            for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
                state_reg[e] <= ES_ADDRESS;
                todo_reg[e]  <= 2'd0;
                pend_reg[e]  <= 2'd0;
            end
        end else begin
            for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
                // Offset reads
                pend_reg[e] <= pend_reg[e] + {1'b0, take_off0[e] || take_off1[e]} -
                    {1'b0, off_valid && (off_entry == e[ENTRY_W-1:0])};
                if (take_off0[e]) begin
                    todo_reg[e][0] <= 1'b0;
                end
                if (take_off1[e]) begin
                    todo_reg[e][1] <= 1'b0;
                end

                // Offsets address known
                if (address_valid_reg && (address_entry_reg == e[ENTRY_W-1:0])) begin
                    state_reg[e] <= ES_OFFSETS;
                    todo_reg[e]  <= grant_split ? 2'b11 : 2'b01;
                end

                // Preparation steps
                if (valid_reg[e] && (state_reg[e] == ES_OFFSETS) && (todo_reg[e] == 2'd0) &&
                    (pend_reg[e] == 2'd0)) begin
                    state_reg[e] <= ES_PREP;
                end
                if (prep_pick_valid && (prep_pick == e[ENTRY_W-1:0])) begin
                    state_reg[e] <= ES_PREPPING;
                end
                if (p2_valid_reg && (p2_entry_reg == e[ENTRY_W-1:0])) begin
                    state_reg[e] <= ES_STAGED;
                end

                // Abort or give-back
                if (abort_valid && valid_reg[e] && abort_mask[job_reg[e][JOB_W-1:1]]) begin
                    dead_reg[e] <= 1'b1;
                end
                if (unstage_valid && valid_reg[e] && (job_reg[e][JOB_W-1:1] == unstage_queue)) begin
                    dead_reg[e] <= 1'b1;
                end

                // Leave
                if (dead_free[e] || (frame_done && (sel_entry == e[ENTRY_W-1:0]))) begin
                    valid_reg[e] <= 1'b0;
                end

                // Grant
                if (alloc && (free_entry == e[ENTRY_W-1:0])) begin
                    valid_reg[e] <= 1'b1;
                    dead_reg[e]  <= grant_dead;
                    state_reg[e] <= ES_ADDRESS;
                    todo_reg[e]  <= 2'd0;
                    pend_reg[e]  <= 2'd0;
                end
            end
        end
    end

    // Entry data
    always @(posedge clk) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            if (alloc && (free_entry == e[ENTRY_W-1:0])) begin
                job_reg[e]  <= bag_job;
                bag_reg[e]  <= bag_num;
                err0_reg[e] <= 1'b0;
                err1_reg[e] <= 1'b0;
                iblk_reg[e] <= alloc_iblk;
                wblk_reg[e] <= alloc_wblk;
                for (j = 0; j < NUM_ENTRIES; j = j + 1) begin
                    older_reg[j][e] <= valid_reg[j];
                    older_reg[e][j] <= 1'b0;
                end
            end

            if (address_valid_reg && (address_entry_reg == e[ENTRY_W-1:0])) begin
                idx64_reg[e]    <= grant_idx64;
                wsum_reg[e]     <= (grant_pool == `LG_POOL_WSUM);
                off_beat_reg[e] <= grant_off_addr[`LG_ADDR_W-1:6];
                off_lo_reg[e]   <= grant_off_addr[5:2];
                split_reg[e]    <= grant_split;
            end

            // Offsets arrive
            if (off_valid && (off_entry == e[ENTRY_W-1:0])) begin
                if (!off_part) begin
                    first_reg[e]     <= off_value0;
                    first_bad_reg[e] <= off_bad0;
                    err0_reg[e]      <= err0_reg[e] || off_error;
                    if (!err0_reg[e]) begin
                        resp0_reg[e] <= off_resp;
                    end
                    if (!split_reg[e]) begin
                        last_reg[e]     <= off_value1;
                        last_bad_reg[e] <= off_bad1;
                    end
                end else begin
                    last_reg[e]     <= off_value1;
                    last_bad_reg[e] <= off_bad1;
                    err1_reg[e]     <= err1_reg[e] || off_error;
                    if (!err1_reg[e]) begin
                        resp1_reg[e] <= off_resp;
                    end
                end
            end

            // Prepared
            if (p2_valid_reg && (p2_entry_reg == e[ENTRY_W-1:0])) begin
                ia_reg[e]    <= p2_ia_reg;
                wa_reg[e]    <= p2_wa_reg;
                irl_reg[e]   <= p2_idx_rel[19:8];
                ilb_reg[e]   <= p2_idx_rel[7:6];
                wrl_reg[e]   <= p2_wgt_rel[19:8];
                wlb_reg[e]   <= p2_wgt_rel[7:6];
                count_reg[e] <= p2_count_reg;
                cause_reg[e] <= p2_cause_reg;
                resp_reg[e]  <= p2_resp_reg;
            end
        end
    end

endmodule
