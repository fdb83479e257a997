`include "lg_defines.vh"

// Index unit. Granted bags are staged in a shared pool that reads their
// offsets and first index and weight blocks ahead of time. A free lane takes
// the oldest staged bag of an enabled queue, owns its blocks from then on and
// refills them itself, and the lanes take turns to issue one lookup per cycle.
// Index, weight and offset data come back over the shared stream-read bus into
// blocks reserved before the read is asked for.
module lg_index (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             abort_valid,
    input  wire [       `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [       `LG_NUM_QUEUES-1:0] index_q_busy,
    input  wire [`LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    input  wire                             bag_valid,
    output wire                             bag_ready,
    input  wire [            `LG_JOB_W-1:0] bag_job,
    input  wire [            `LG_BAG_W-1:0] bag_num,
    input  wire [       `LG_NUM_QUEUES-1:0] q_frame_en,
    input  wire                             unstage_valid,
    input  wire [          `LG_QUEUE_W-1:0] unstage_queue,
    output wire                             si_req_valid,
    input  wire                             si_req_ready,
    output wire [           `LG_ADDR_W-1:0] si_req_addr,
    output wire [          `LG_BEATS_W-1:0] si_req_beats,
    output wire [         `LG_SR_TAG_W-1:0] si_req_tag,
    output wire [          `LG_QUEUE_W-1:0] si_req_queue,
    input  wire                             sr_valid,
    input  wire [      `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [         `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [           `LG_DATA_W-1:0] sr_data,
    input  wire [                      1:0] sr_resp,
    input  wire                             sr_last,
    output wire                             lk_valid,
    input  wire                             lk_ready,
    output wire [            `LG_JOB_W-1:0] lk_job,
    output wire [           `LG_LANE_W-1:0] lk_lane,
    output wire [            `LG_WIN_W-1:0] lk_slot,
    output wire [          `LG_TABLE_W-1:0] lk_table,
    output wire                             lk_gen_slot,
    output wire [            `LG_ROW_W-1:0] lk_row,
    output wire [          `LG_BEATS_W-1:0] lk_beats,
    output wire                             win_valid,
    output wire [           `LG_LANE_W-1:0] win_lane,
    output wire [            `LG_WIN_W-1:0] win_slot,
    output wire                             win_end,
    output wire [                     31:0] win_weight,
    output wire [                      5:0] win_offset,
    output wire [         `LG_BAGLEN_W-1:0] win_count,
    output wire [             `LG_EC_W-1:0] win_cause,
    output wire [                      1:0] win_resp,
    output wire [            `LG_POS_W-1:0] win_pos,
    output wire                             frm_valid,
    output wire [           `LG_LANE_W-1:0] frm_lane,
    output wire [            `LG_JOB_W-1:0] frm_job,
    output wire [            `LG_BAG_W-1:0] frm_bag,
    input  wire [        `LG_NUM_LANES-1:0] win_retire,
    input  wire [        `LG_NUM_LANES-1:0] lane_stop,
    input  wire [        `LG_NUM_LANES-1:0] lane_idle,
    input  wire                             lane_free_valid,
    input  wire [           `LG_LANE_W-1:0] lane_free_lane
);

    localparam LANES = `LG_NUM_LANES;
    localparam LANE_W = `LG_LANE_W;
    localparam NUM_ENTRIES = 16;
    localparam ENTRY_W = 4;
    localparam NUM_BLOCKS = 32;
    localparam BLK_W = 5;
    localparam RAM_DEPTH = NUM_BLOCKS * 4;
    localparam RAM_ADDR_W = BLK_W + 2;
    localparam BEAT_W = `LG_ADDR_W - 6;
    localparam AGENTS = NUM_ENTRIES + LANES;
    localparam AGENT_W = 5;
    localparam JI_W = `LG_JI_W;
    localparam ENT_Q_W = NUM_ENTRIES * `LG_QUEUE_W;

    // Stream-read tag kinds in tag bits 7:6
    localparam [1:0] TAG_OFF = 2'd0;
    localparam [1:0] TAG_IDX = 2'd1;
    localparam [1:0] TAG_WGT = 2'd2;

    integer b;
    integer l;
    genvar g;

    // Block state: empty, pending (neither flag) or full
    reg  [        NUM_BLOCKS-1:0] iempty_reg;
    reg  [        NUM_BLOCKS-1:0] ifull_reg;
    reg  [        NUM_BLOCKS-1:0] wempty_reg;
    reg  [        NUM_BLOCKS-1:0] wfull_reg;
    reg  [      NUM_BLOCKS*2-1:0] iwrite_reg;
    reg  [      NUM_BLOCKS*2-1:0] wwrite_reg;
    reg  [      NUM_BLOCKS*4-1:0] ierr_reg;
    reg  [      NUM_BLOCKS*4-1:0] werr_reg;
    reg  [      NUM_BLOCKS*8-1:0] iresp_reg;
    reg  [      NUM_BLOCKS*8-1:0] wresp_reg;
    reg  [        NUM_BLOCKS-1:0] ifree_reg;
    reg  [        NUM_BLOCKS-1:0] wfree_reg;

    // Lane wiring
    wire [             LANES-1:0] lane_idle_out;
    wire [             LANES-1:0] lane_busy;
    wire [ LANES*`LG_QUEUE_W-1:0] lane_queue;
    wire [     LANES*2*BLK_W-1:0] lane_iptr;
    wire [     LANES*2*BLK_W-1:0] lane_wptr;
    wire [             LANES-1:0] lane_pick_req;
    wire [             LANES-1:0] lane_pick;
    wire [             LANES-1:0] lane_pick_end;
    wire [    LANES*`LG_EC_W-1:0] lane_pick_cause;
    wire [           LANES*2-1:0] lane_pick_resp;
    wire [          LANES*16-1:0] lane_pick_pos;
    wire [  LANES*RAM_ADDR_W-1:0] lane_pick_iaddr;
    wire [  LANES*RAM_ADDR_W-1:0] lane_pick_waddr;
    wire [           LANES*4-1:0] lane_pick_ioff;
    wire [           LANES*4-1:0] lane_pick_woff;
    wire [             LANES-1:0] lane_rel_ivalid;
    wire [       LANES*BLK_W-1:0] lane_rel_iblk;
    wire [             LANES-1:0] lane_rel_wvalid;
    wire [       LANES*BLK_W-1:0] lane_rel_wblk;
    wire [             LANES-1:0] lane_req_valid;
    wire [      LANES*BEAT_W-1:0] lane_req_beat;
    wire [           LANES*2-1:0] lane_req_len;
    wire [             LANES-1:0] lane_req_wgt;
    wire [       LANES*BLK_W-1:0] lane_req_blk;
    wire [             LANES-1:0] lane_kill;
    wire [             LANES-1:0] lane_frame;
    wire [             LANES-1:0] issue_halt;
    wire [             LANES-1:0] issue_drop_early;
    wire [             LANES-1:0] issue_drop_late;
    wire [             LANES-1:0] issue_emit;
    wire [             LANES-1:0] issue_emit_end;
    wire                          issue_advance;

    // Stage wiring
    wire [        NUM_BLOCKS-1:0] stage_rel_iblk;
    wire [        NUM_BLOCKS-1:0] stage_rel_wblk;
    wire [       NUM_ENTRIES-1:0] ent_req_valid;
    wire [NUM_ENTRIES*BEAT_W-1:0] ent_req_beat;
    wire [     NUM_ENTRIES*2-1:0] ent_req_len;
    wire [       NUM_ENTRIES-1:0] ent_req_off;
    wire [       NUM_ENTRIES-1:0] ent_req_part;
    wire [       NUM_ENTRIES-1:0] ent_req_wgt;
    wire [ NUM_ENTRIES*BLK_W-1:0] ent_req_blk;
    wire [       NUM_ENTRIES-1:0] ent_req_take;
    wire [    `LG_NUM_QUEUES-1:0] stage_q_busy;
    wire                          frame_avail;
    wire [           ENTRY_W-1:0] frame_entry;
    wire [         `LG_JOB_W-1:0] frame_job;
    wire                          sel_dead;
    wire [         `LG_BAG_W-1:0] sel_bag;
    wire [        `LG_ADDR_W-1:0] sel_ia;
    wire [        `LG_ADDR_W-1:0] sel_wa;
    wire [                  11:0] sel_irl;
    wire [                   1:0] sel_ilb;
    wire [                  11:0] sel_wrl;
    wire [                   1:0] sel_wlb;
    wire [      `LG_BAGLEN_W-1:0] sel_count;
    wire [          `LG_EC_W-1:0] sel_cause;
    wire [                   1:0] sel_resp;
    wire [             BLK_W-1:0] sel_iblk;
    wire [             BLK_W-1:0] sel_wblk;

    // Free blocks for a new grant
    reg  [             BLK_W-1:0] alloc_iblk;
    reg  [             BLK_W-1:0] alloc_wblk;
    always @(*) begin
        alloc_iblk = {BLK_W{1'b0}};
        alloc_wblk = {BLK_W{1'b0}};
        for (b = NUM_BLOCKS - 1; b >= 0; b = b - 1) begin
            if (ifree_reg[b]) begin
                alloc_iblk = b[BLK_W-1:0];
            end
            if (wfree_reg[b]) begin
                alloc_wblk = b[BLK_W-1:0];
            end
        end
    end
    wire                    grant_take = bag_valid && bag_ready;

    // Stream-read responses
    reg                     rsp_valid_reg;
    reg  [`LG_SR_TAG_W-1:0] rsp_tag_reg;
    reg  [  `LG_DATA_W-1:0] rsp_data_reg;
    reg  [             1:0] rsp_resp_reg;
    reg                     rsp_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= sr_valid && (sr_client == `LG_SR_INDEX);
        end
    end

    always @(posedge clk) begin
        if (sr_valid && (sr_client == `LG_SR_INDEX)) begin
            rsp_tag_reg  <= sr_tag;
            rsp_data_reg <= sr_data;
            rsp_resp_reg <= sr_resp;
            rsp_last_reg <= sr_last;
        end
    end

    wire [             1:0] rsp_kind = rsp_tag_reg[7:6];
    wire [       BLK_W-1:0] rsp_blk = rsp_tag_reg[BLK_W-1:0];
    wire                    rsp_off = rsp_valid_reg && (rsp_kind == TAG_OFF);
    wire                    rsp_idx = rsp_valid_reg && (rsp_kind == TAG_IDX);
    wire                    rsp_wgt = rsp_valid_reg && (rsp_kind == TAG_WGT);
    wire [             1:0] rsp_ibeat = iwrite_reg[rsp_blk*2+:2];
    wire [             1:0] rsp_wbeat = wwrite_reg[rsp_blk*2+:2];
    wire [             3:0] rsp_ibeat_mask = 4'd1 << rsp_ibeat;
    wire [             3:0] rsp_wbeat_mask = 4'd1 << rsp_wbeat;
    wire [             7:0] rsp_ibeat_field = 8'd3 << (2 * rsp_ibeat);
    wire [             7:0] rsp_wbeat_field = 8'd3 << (2 * rsp_wbeat);
    wire [             7:0] rsp_resp_field = {6'd0, rsp_resp_reg};

    wire [     ENT_Q_W-1:0] ent_req_queue;

    // Read requests: staged entries and lanes take turns
    wire [      AGENTS-1:0] agent_request = {lane_req_valid, ent_req_valid};
    wire [      AGENTS-1:0] agent_grant;
    /* verilator lint_off UNUSEDSIGNAL */
    // The top bit only separates lanes from entries, which the grant vector already does
    wire [     AGENT_W-1:0] agent_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                    agent_any;

    reg                     r1_valid_reg;
    reg  [      BEAT_W-1:0] r1_beat_reg;
    reg  [             1:0] r1_len_reg;
    reg  [`LG_SR_TAG_W-1:0] r1_tag_reg;
    reg  [ `LG_QUEUE_W-1:0] r1_queue_reg;

    wire                    r1_load = !r1_valid_reg || si_req_ready;
    wire                    req_take = r1_load && agent_any;

    lg_rr_arb #(
        .N    (AGENTS),
        .IDX_W(AGENT_W)
    ) u_req_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (agent_request),
        .advance    (req_take),
        .grant      (agent_grant),
        .grant_index(agent_index),
        .grant_valid(agent_any)
    );

    reg [     BEAT_W-1:0] pick_beat;
    reg [            1:0] pick_len;
    reg                   pick_off;
    reg                   pick_part;
    reg                   pick_wgt;
    reg [      BLK_W-1:0] pick_blk;
    reg [`LG_QUEUE_W-1:0] pick_queue;
    always @(*) begin
        pick_beat  = {BEAT_W{1'b0}};
        pick_len   = 2'd0;
        pick_off   = 1'b0;
        pick_part  = 1'b0;
        pick_wgt   = 1'b0;
        pick_blk   = {BLK_W{1'b0}};
        pick_queue = {`LG_QUEUE_W{1'b0}};
        for (b = 0; b < NUM_ENTRIES; b = b + 1) begin
            if (agent_grant[b]) begin
                pick_beat  = ent_req_beat[b*BEAT_W+:BEAT_W];
                pick_len   = ent_req_len[b*2+:2];
                pick_off   = ent_req_off[b];
                pick_part  = ent_req_part[b];
                pick_wgt   = ent_req_wgt[b];
                pick_blk   = ent_req_blk[b*BLK_W+:BLK_W];
                pick_queue = ent_req_queue[b*`LG_QUEUE_W+:`LG_QUEUE_W];
            end
        end
        for (b = 0; b < LANES; b = b + 1) begin
            if (agent_grant[NUM_ENTRIES+b]) begin
                pick_beat  = lane_req_beat[b*BEAT_W+:BEAT_W];
                pick_len   = lane_req_len[b*2+:2];
                pick_wgt   = lane_req_wgt[b];
                pick_blk   = lane_req_blk[b*BLK_W+:BLK_W];
                pick_queue = lane_queue[b*`LG_QUEUE_W+:`LG_QUEUE_W];
            end
        end
    end

    wire [`LG_SR_TAG_W-1:0] pick_tag = pick_off ? {TAG_OFF, pick_part, 1'b0, agent_index[ENTRY_W-1:0]} :
        {(pick_wgt ? TAG_WGT : TAG_IDX), 1'b0, pick_blk};
    wire pick_iblk = req_take && !pick_off && !pick_wgt;
    wire pick_wblk = req_take && !pick_off && pick_wgt;

    assign ent_req_take = agent_grant[NUM_ENTRIES-1:0] & {NUM_ENTRIES{req_take}};

    always @(posedge clk) begin
        if (!rst_n) begin
            r1_valid_reg <= 1'b0;
        end else if (r1_load) begin
            r1_valid_reg <= agent_any;
        end
    end

    always @(posedge clk) begin
        if (req_take) begin
            r1_beat_reg  <= pick_beat;
            r1_len_reg   <= pick_len;
            r1_tag_reg   <= pick_tag;
            r1_queue_reg <= pick_queue;
        end
    end

    assign si_req_valid = r1_valid_reg;
    assign si_req_addr  = {r1_beat_reg, 6'd0};
    assign si_req_beats = {{(`LG_BEATS_W - 2) {1'b0}}, r1_len_reg} + 1'b1;
    assign si_req_tag   = r1_tag_reg;
    assign si_req_queue = r1_queue_reg;

    // Framing, first cycle: choose a free lane and the oldest staged bag
    reg                 f1_valid_reg;
    reg [   LANE_W-1:0] f1_lane_reg;
    reg [  ENTRY_W-1:0] f1_entry_reg;
    reg [`LG_JOB_W-1:0] f1_job_reg;

    reg                 free_lane_any;
    reg [   LANE_W-1:0] free_lane;
    always @(*) begin
        free_lane_any = 1'b0;
        free_lane     = {LANE_W{1'b0}};
        for (l = LANES - 1; l >= 0; l = l - 1) begin
            if (lane_idle_out[l]) begin
                free_lane_any = 1'b1;
                free_lane     = l[LANE_W-1:0];
            end
        end
    end

    wire f0_pick = !f1_valid_reg && free_lane_any && frame_avail;

    always @(posedge clk) begin
        if (!rst_n) begin
            f1_valid_reg <= 1'b0;
        end else begin
            f1_valid_reg <= f0_pick;
        end
    end

    always @(posedge clk) begin
        if (f0_pick) begin
            f1_lane_reg  <= free_lane;
            f1_entry_reg <= frame_entry;
            f1_job_reg   <= frame_job;
        end
    end

    // Framing, second cycle: load the lane unless the bag was aborted or paused
    wire [`LG_QUEUE_W-1:0] f1_queue = f1_job_reg[`LG_JOB_W-1:1];
    wire f1_cancel = sel_dead || (abort_valid && abort_mask[f1_queue]) || !q_frame_en[f1_queue];
    wire frame_go = f1_valid_reg && !f1_cancel;

    wire [2*BLK_W-1:0] f1_lane_iptr = lane_iptr[f1_lane_reg*2*BLK_W+:2*BLK_W];
    wire [2*BLK_W-1:0] f1_lane_wptr = lane_wptr[f1_lane_reg*2*BLK_W+:2*BLK_W];
    wire [BLK_W-1:0] f1_iold = f1_lane_iptr[sel_ia[8]*BLK_W+:BLK_W];
    wire [BLK_W-1:0] f1_iother = f1_lane_iptr[(!sel_ia[8])*BLK_W+:BLK_W];
    wire [BLK_W-1:0] f1_wold = f1_lane_wptr[sel_wa[8]*BLK_W+:BLK_W];
    wire [BLK_W-1:0] f1_wother = f1_lane_wptr[(!sel_wa[8])*BLK_W+:BLK_W];

    // Bag fields of the job. The fields are gathered per job slot first and
    // selected with an AND-OR multiplexer, because an indexed part-select of
    // job_info synthesizes as a shifter across every record.
    localparam FRAME_W = 6 + `LG_DIM_W + `LG_FMT_W + 1 + 2 + `LG_TABLE_W + 1 + 64 + `LG_ROWS_W + 2 + 6;

    wire [`LG_NUM_JOBS*FRAME_W-1:0] frame_fields;
    reg  [             FRAME_W-1:0] f1_fields;

    generate
        for (g = 0; g < `LG_NUM_JOBS; g = g + 1) begin : g_frame_fields
            assign frame_fields[g*FRAME_W+:FRAME_W] = {
                job_info[g*JI_W+`LG_JI_TBL_BASE+:6],
                job_info[g*JI_W+`LG_JI_TBL_DIM+:`LG_DIM_W],
                job_info[g*JI_W+`LG_JI_TBL_FMT+:`LG_FMT_W],
                job_info[g*JI_W+`LG_JI_IDX64],
                job_info[g*JI_W+`LG_JI_POOL+:2],
                job_info[g*JI_W+`LG_JI_TABLE+:`LG_TABLE_W],
                job_info[g*JI_W+`LG_JI_GEN_SLOT],
                job_info[g*JI_W+`LG_JI_PAD+:64],
                job_info[g*JI_W+`LG_JI_TBL_ROWS+:`LG_ROWS_W],
                job_info[g*JI_W+`LG_JI_OOB+:2],
                job_info[g*JI_W+`LG_JI_TBL_STRIDE+:6]
            };
        end
    endgenerate

    always @(*) begin
        f1_fields = {FRAME_W{1'b0}};
        for (b = 0; b < `LG_NUM_JOBS; b = b + 1) begin
            f1_fields = f1_fields | (frame_fields[b*FRAME_W+:FRAME_W] & {FRAME_W{f1_job_reg == b[`LG_JOB_W-1:0]}});
        end
    end

    wire [            5:0] f1_base_low;
    wire [  `LG_DIM_W-1:0] f1_dim;
    wire [  `LG_FMT_W-1:0] f1_fmt;
    wire                   f1_idx64;
    wire [            1:0] f1_pool;
    wire [`LG_TABLE_W-1:0] f1_table;
    wire                   f1_gen_slot;
    wire [           63:0] f1_pad;
    wire [ `LG_ROWS_W-1:0] f1_rows;
    wire [            1:0] f1_oob;
    wire [            5:0] f1_stride_low;

    assign {f1_base_low, f1_dim, f1_fmt, f1_idx64, f1_pool, f1_table, f1_gen_slot, f1_pad, f1_rows, f1_oob,
            f1_stride_low} = f1_fields;

    wire        f1_wsum = (f1_pool == `LG_POOL_WSUM);
    reg  [12:0] f1_row_bytes;
    always @(*) begin
        case (f1_fmt)
            `LG_FMT_BF16, `LG_FMT_FP16: f1_row_bytes = {1'b0, f1_dim, 1'b0};
            `LG_FMT_FP8:                f1_row_bytes = {2'd0, f1_dim};
            `LG_FMT_INT8:               f1_row_bytes = {2'd0, f1_dim} + 13'd8;
            `LG_FMT_INT4:               f1_row_bytes = {3'd0, f1_dim[`LG_DIM_W-1:1]} + 13'd8;
            default:                    f1_row_bytes = {f1_dim, 2'd0};
        endcase
    end

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_frame
            assign lane_frame[g] = frame_go && (f1_lane_reg == g[LANE_W-1:0]);
        end
    endgenerate

    // Framing message
    reg                 frm_valid_reg;
    reg [   LANE_W-1:0] frm_lane_reg;
    reg [`LG_JOB_W-1:0] frm_job_reg;
    reg [`LG_BAG_W-1:0] frm_bag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            frm_valid_reg <= 1'b0;
        end else begin
            frm_valid_reg <= frame_go;
        end
    end

    always @(posedge clk) begin
        if (frame_go) begin
            frm_lane_reg <= f1_lane_reg;
            frm_job_reg  <= f1_job_reg;
            frm_bag_reg  <= sel_bag;
        end
    end

    assign frm_valid = frm_valid_reg;
    assign frm_lane  = frm_lane_reg;
    assign frm_job   = frm_job_reg;
    assign frm_bag   = frm_bag_reg;

    // Block releases from lanes, the stage and framing
    reg [NUM_BLOCKS-1:0] clear_iblk;
    reg [NUM_BLOCKS-1:0] clear_wblk;
    reg [NUM_BLOCKS-1:0] free_iblk;
    reg [NUM_BLOCKS-1:0] free_wblk;
    always @(*) begin
        clear_iblk = stage_rel_iblk;
        clear_wblk = stage_rel_wblk;
        free_iblk  = stage_rel_iblk;
        free_wblk  = stage_rel_wblk;
        for (l = 0; l < LANES; l = l + 1) begin
            if (lane_rel_ivalid[l]) begin
                clear_iblk[lane_rel_iblk[l*BLK_W+:BLK_W]] = 1'b1;
            end
            if (lane_rel_wvalid[l]) begin
                clear_wblk[lane_rel_wblk[l*BLK_W+:BLK_W]] = 1'b1;
            end
        end
        if (frame_go) begin
            clear_iblk[f1_iold]   = 1'b1;
            clear_iblk[f1_iother] = 1'b1;
            clear_wblk[f1_wold]   = 1'b1;
            clear_wblk[f1_wother] = 1'b1;
            free_iblk[f1_iold]    = 1'b1;
            free_wblk[f1_wold]    = 1'b1;
        end
    end

    // Block state
    always @(posedge clk) begin
        if (!rst_n) begin
            iempty_reg <= {NUM_BLOCKS{1'b1}};
            ifull_reg  <= {NUM_BLOCKS{1'b0}};
            wempty_reg <= {NUM_BLOCKS{1'b1}};
            wfull_reg  <= {NUM_BLOCKS{1'b0}};
            ifree_reg  <= {{(NUM_BLOCKS / 2) {1'b0}}, {(NUM_BLOCKS / 2) {1'b1}}};
            wfree_reg  <= {{(NUM_BLOCKS / 2) {1'b0}}, {(NUM_BLOCKS / 2) {1'b1}}};
        end else begin
            for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
                if (pick_iblk && (pick_blk == b[BLK_W-1:0])) begin
                    iempty_reg[b] <= 1'b0;
                    ifull_reg[b]  <= 1'b0;
                end else if (clear_iblk[b]) begin
                    iempty_reg[b] <= 1'b1;
                    ifull_reg[b]  <= 1'b0;
                end else if (rsp_idx && rsp_last_reg && (rsp_blk == b[BLK_W-1:0])) begin
                    ifull_reg[b] <= 1'b1;
                end

                if (pick_wblk && (pick_blk == b[BLK_W-1:0])) begin
                    wempty_reg[b] <= 1'b0;
                    wfull_reg[b]  <= 1'b0;
                end else if (clear_wblk[b]) begin
                    wempty_reg[b] <= 1'b1;
                    wfull_reg[b]  <= 1'b0;
                end else if (rsp_wgt && rsp_last_reg && (rsp_blk == b[BLK_W-1:0])) begin
                    wfull_reg[b] <= 1'b1;
                end

                if (grant_take && (alloc_iblk == b[BLK_W-1:0])) begin
                    ifree_reg[b] <= 1'b0;
                end else if (free_iblk[b]) begin
                    ifree_reg[b] <= 1'b1;
                end
                if (grant_take && (alloc_wblk == b[BLK_W-1:0])) begin
                    wfree_reg[b] <= 1'b0;
                end else if (free_wblk[b]) begin
                    wfree_reg[b] <= 1'b1;
                end
            end
        end
    end

    // Beat position and error flags of each block
    always @(posedge clk) begin
        for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
            if (pick_iblk && (pick_blk == b[BLK_W-1:0])) begin
                iwrite_reg[b*2+:2] <= pick_beat[1:0];
                ierr_reg[b*4+:4]   <= 4'd0;
            end else if (rsp_idx && (rsp_blk == b[BLK_W-1:0])) begin
                iwrite_reg[b*2+:2] <= rsp_ibeat + 1'b1;
                if (rsp_resp_reg[1]) begin
                    ierr_reg[b*4+:4] <= ierr_reg[b*4+:4] | rsp_ibeat_mask;
                    iresp_reg[b*8+:8] <= (iresp_reg[b*8+:8] & ~rsp_ibeat_field) | (rsp_resp_field << (2 * rsp_ibeat));
                end
            end

            if (pick_wblk && (pick_blk == b[BLK_W-1:0])) begin
                wwrite_reg[b*2+:2] <= pick_beat[1:0];
                werr_reg[b*4+:4]   <= 4'd0;
            end else if (rsp_wgt && (rsp_blk == b[BLK_W-1:0])) begin
                wwrite_reg[b*2+:2] <= rsp_wbeat + 1'b1;
                if (rsp_resp_reg[1]) begin
                    werr_reg[b*4+:4] <= werr_reg[b*4+:4] | rsp_wbeat_mask;
                    wresp_reg[b*8+:8] <= (wresp_reg[b*8+:8] & ~rsp_wbeat_field) | (rsp_resp_field << (2 * rsp_wbeat));
                end
            end
        end
    end

    // Index and weight blocks
    wire [RAM_ADDR_W-1:0] s0_iaddr;
    wire [RAM_ADDR_W-1:0] s0_waddr;
    wire [`LG_DATA_W-1:0] idx_rdata;
    wire [`LG_DATA_W-1:0] wgt_rdata;

    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (RAM_DEPTH),
        .ADDR_W(RAM_ADDR_W),
        .GROUPS(1)
    ) u_idx_ram (
        .clk    (clk),
        .wr_en  (rsp_idx),
        .wr_mask(1'b1),
        .wr_addr({rsp_blk, rsp_ibeat}),
        .wr_data(rsp_data_reg),
        .rd_en  (issue_advance),
        .rd_addr(s0_iaddr),
        .rd_data(idx_rdata)
    );

    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (RAM_DEPTH),
        .ADDR_W(RAM_ADDR_W),
        .GROUPS(1)
    ) u_wgt_ram (
        .clk    (clk),
        .wr_en  (rsp_wgt),
        .wr_mask(1'b1),
        .wr_addr({rsp_blk, rsp_wbeat}),
        .wr_data(rsp_data_reg),
        .rd_en  (issue_advance),
        .rd_addr(s0_waddr),
        .rd_data(wgt_rdata)
    );

    // Staging pool
    lg_index_stage #(
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W),
        .NUM_BLOCKS (NUM_BLOCKS),
        .BLK_W      (BLK_W)
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .abort_valid  (abort_valid),
        .abort_mask   (abort_mask),
        .unstage_valid(unstage_valid),
        .unstage_queue(unstage_queue),
        .job_info     (job_info),
        .q_frame_en   (q_frame_en),
        .stage_q_busy (stage_q_busy),
        .bag_valid    (bag_valid),
        .bag_ready    (bag_ready),
        .bag_job      (bag_job),
        .bag_num      (bag_num),
        .alloc_iblk   (alloc_iblk),
        .alloc_wblk   (alloc_wblk),
        .iblk_empty   (iempty_reg),
        .iblk_full    (ifull_reg),
        .wblk_empty   (wempty_reg),
        .wblk_full    (wfull_reg),
        .release_iblk (stage_rel_iblk),
        .release_wblk (stage_rel_wblk),
        .req_valid    (ent_req_valid),
        .req_beat     (ent_req_beat),
        .req_len      (ent_req_len),
        .req_off      (ent_req_off),
        .req_part     (ent_req_part),
        .req_wgt      (ent_req_wgt),
        .req_blk      (ent_req_blk),
        .req_queue    (ent_req_queue),
        .req_take     (ent_req_take),
        .off_valid    (rsp_off),
        .off_entry    (rsp_tag_reg[ENTRY_W-1:0]),
        .off_part     (rsp_tag_reg[5]),
        .off_data     (rsp_data_reg),
        .off_resp     (rsp_resp_reg),
        .frame_avail  (frame_avail),
        .frame_entry  (frame_entry),
        .frame_job    (frame_job),
        .sel_entry    (f1_entry_reg),
        .sel_dead     (sel_dead),
        .sel_bag      (sel_bag),
        .sel_ia       (sel_ia),
        .sel_wa       (sel_wa),
        .sel_irl      (sel_irl),
        .sel_ilb      (sel_ilb),
        .sel_wrl      (sel_wrl),
        .sel_wlb      (sel_wlb),
        .sel_count    (sel_count),
        .sel_cause    (sel_cause),
        .sel_resp     (sel_resp),
        .sel_iblk     (sel_iblk),
        .sel_wblk     (sel_wblk),
        .frame_done   (frame_go)
    );

    // Bag lanes
    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_lane
            // lane_stop of the previous bag may still be high while the frame message is out
            wire stop_seen = lane_stop[g] && !(frm_valid_reg && (frm_lane_reg == g[LANE_W-1:0]));

            assign lane_kill[g] = lane_busy[g] && (stop_seen ||
                (abort_valid && abort_mask[lane_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W]]));

            lg_index_lane #(
                .LANE      (g),
                .NUM_BLOCKS(NUM_BLOCKS),
                .BLK_W     (BLK_W)
            ) u_lane (
                .clk           (clk),
                .rst_n         (rst_n),
                .frame         (lane_frame[g]),
                .frame_queue   (f1_queue),
                .frame_idx64   (f1_idx64),
                .frame_wsum    (f1_wsum),
                .frame_ia      (sel_ia),
                .frame_wa      (sel_wa),
                .frame_irl     (sel_irl),
                .frame_ilb     (sel_ilb),
                .frame_wrl     (sel_wrl),
                .frame_wlb     (sel_wlb),
                .frame_count   (sel_count),
                .frame_cause   (sel_cause),
                .frame_resp    (sel_resp),
                .frame_iblk    (sel_iblk),
                .frame_wblk    (sel_wblk),
                .idle          (lane_idle_out[g]),
                .busy          (lane_busy[g]),
                .queue         (lane_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W]),
                .iptr          (lane_iptr[g*2*BLK_W+:2*BLK_W]),
                .wptr          (lane_wptr[g*2*BLK_W+:2*BLK_W]),
                .iblk_empty    (iempty_reg),
                .iblk_full     (ifull_reg),
                .iblk_err      (ierr_reg),
                .iblk_eresp    (iresp_reg),
                .wblk_empty    (wempty_reg),
                .wblk_full     (wfull_reg),
                .wblk_err      (werr_reg),
                .wblk_eresp    (wresp_reg),
                .pick_req      (lane_pick_req[g]),
                .pick          (lane_pick[g]),
                .pick_end      (lane_pick_end[g]),
                .pick_cause    (lane_pick_cause[g*`LG_EC_W+:`LG_EC_W]),
                .pick_resp     (lane_pick_resp[g*2+:2]),
                .pick_pos      (lane_pick_pos[g*16+:16]),
                .pick_iaddr    (lane_pick_iaddr[g*RAM_ADDR_W+:RAM_ADDR_W]),
                .pick_waddr    (lane_pick_waddr[g*RAM_ADDR_W+:RAM_ADDR_W]),
                .pick_ioff     (lane_pick_ioff[g*4+:4]),
                .pick_woff     (lane_pick_woff[g*4+:4]),
                .release_ivalid(lane_rel_ivalid[g]),
                .release_iblk  (lane_rel_iblk[g*BLK_W+:BLK_W]),
                .release_wvalid(lane_rel_wvalid[g]),
                .release_wblk  (lane_rel_wblk[g*BLK_W+:BLK_W]),
                .req_valid     (lane_req_valid[g]),
                .req_beat      (lane_req_beat[g*BEAT_W+:BEAT_W]),
                .req_len       (lane_req_len[g*2+:2]),
                .req_wgt       (lane_req_wgt[g]),
                .req_blk       (lane_req_blk[g*BLK_W+:BLK_W]),
                .halt          (issue_halt[g]),
                .kill          (lane_kill[g]),
                .emit          (issue_emit[g]),
                .emit_end      (issue_emit_end[g]),
                .drop          ({1'b0, issue_drop_early[g]} + {1'b0, issue_drop_late[g]}),
                .retire        (win_retire[g]),
                .lane_idle     (lane_idle[g]),
                .lane_free     (lane_free_valid && (lane_free_lane == g[LANE_W-1:0]))
            );
        end
    endgenerate

    // Lane turns for the issue pipeline
    wire [ LANES-1:0] issue_grant;
    wire [LANE_W-1:0] issue_lane;
    wire              issue_any;

    lg_rr_arb #(
        .N    (LANES),
        .IDX_W(LANE_W)
    ) u_issue_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (lane_pick_req),
        .advance    (issue_advance),
        .grant      (issue_grant),
        .grant_index(issue_lane),
        .grant_valid(issue_any)
    );

    assign lane_pick = issue_grant & {LANES{issue_advance}};
    assign s0_iaddr  = lane_pick_iaddr[issue_lane*RAM_ADDR_W+:RAM_ADDR_W];
    assign s0_waddr  = lane_pick_waddr[issue_lane*RAM_ADDR_W+:RAM_ADDR_W];

    lg_index_issue u_issue (
        .clk             (clk),
        .rst_n           (rst_n),
        .frame           (frame_go),
        .frame_lane      (f1_lane_reg),
        .frame_job       (f1_job_reg),
        .frame_table     (f1_table),
        .frame_gen_slot  (f1_gen_slot),
        .frame_pad       (f1_pad),
        .frame_rows      (f1_rows),
        .frame_oob       (f1_oob),
        .frame_wsum      (f1_wsum),
        .frame_idx64     (f1_idx64),
        .frame_base_low  (f1_base_low),
        .frame_stride_low(f1_stride_low),
        .frame_row_bytes (f1_row_bytes),
        .kill            (lane_kill),
        .advance         (issue_advance),
        .s0_valid        (issue_any),
        .s0_lane         (issue_lane),
        .s0_end          (lane_pick_end[issue_lane]),
        .s0_cause        (lane_pick_cause[issue_lane*`LG_EC_W+:`LG_EC_W]),
        .s0_resp         (lane_pick_resp[issue_lane*2+:2]),
        .s0_pos          (lane_pick_pos[issue_lane*16+:16]),
        .s0_ioff         (lane_pick_ioff[issue_lane*4+:4]),
        .s0_woff         (lane_pick_woff[issue_lane*4+:4]),
        .idx_rdata       (idx_rdata),
        .wgt_rdata       (wgt_rdata),
        .halt            (issue_halt),
        .drop_early      (issue_drop_early),
        .drop_late       (issue_drop_late),
        .emit            (issue_emit),
        .emit_end        (issue_emit_end),
        .lk_valid        (lk_valid),
        .lk_ready        (lk_ready),
        .lk_job          (lk_job),
        .lk_lane         (lk_lane),
        .lk_slot         (lk_slot),
        .lk_table        (lk_table),
        .lk_gen_slot     (lk_gen_slot),
        .lk_row          (lk_row),
        .lk_beats        (lk_beats),
        .win_valid       (win_valid),
        .win_lane        (win_lane),
        .win_slot        (win_slot),
        .win_end         (win_end),
        .win_weight      (win_weight),
        .win_offset      (win_offset),
        .win_count       (win_count),
        .win_cause       (win_cause),
        .win_resp        (win_resp),
        .win_pos         (win_pos)
    );

    // Queues held
    reg [`LG_NUM_QUEUES-1:0] lane_q_mask;
    always @(*) begin
        lane_q_mask = {`LG_NUM_QUEUES{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
            if (lane_busy[l]) begin
                lane_q_mask[lane_queue[l*`LG_QUEUE_W+:`LG_QUEUE_W]] = 1'b1;
            end
        end
    end
    assign index_q_busy = stage_q_busy | lane_q_mask;

endmodule
