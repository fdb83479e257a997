`include "lg_defines.vh"

// Index unit. Granted bags are staged in a shared pool that reads their
// offsets and first index and weight blocks ahead of time. A free lane takes
// the oldest staged bag of an enabled queue, owns its blocks from then on and
// refills them itself, and the lanes take turns to issue one lookup per cycle.
// Index, weight and offset data come back over the shared stream-read bus into
// blocks reserved before the read is asked for. Each lane changes waiter bank
// at every framing, so a lane whose bag ended early is framed again once the
// bank it returns to has no waiters left.
module lg_index #(
    parameter NUM_JOBS    = `LG_NUM_JOBS,
    parameter JOB_W       = `LG_JOB_W,
    parameter NUM_LANES   = `LG_NUM_LANES,
    parameter LANE_W      = `LG_LANE_W,
    parameter NUM_ENTRIES = 16,
    parameter ENTRY_W     = 4,
    parameter NUM_BLOCKS  = 32,
    parameter BLK_W       = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       abort_valid,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [ `LG_NUM_QUEUES-1:0] index_q_busy,
    input  wire                       jctx_valid,
    input  wire [          JOB_W-1:0] jctx_job,
    input  wire [       `LG_XI_W-1:0] jctx_info,
    input  wire [       NUM_JOBS-1:0] job_valid,
    input  wire                       bag_valid,
    output wire                       bag_ready,
    input  wire [          JOB_W-1:0] bag_job,
    input  wire [      `LG_BAG_W-1:0] bag_num,
    input  wire [ `LG_NUM_QUEUES-1:0] q_frame_en,
    input  wire                       unstage_valid,
    input  wire [    `LG_QUEUE_W-1:0] unstage_queue,
    output wire                       si_req_valid,
    input  wire                       si_req_ready,
    output wire [     `LG_ADDR_W-1:0] si_req_addr,
    output wire [    `LG_BEATS_W-1:0] si_req_beats,
    output wire [   `LG_SR_TAG_W-1:0] si_req_tag,
    output wire [    `LG_QUEUE_W-1:0] si_req_queue,
    input  wire                       sr_valid,
    input  wire [`LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [   `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [     `LG_DATA_W-1:0] sr_data,
    input  wire [                1:0] sr_resp,
    input  wire                       sr_last,
    output wire                       lk_valid,
    input  wire                       lk_ready,
    output wire [          JOB_W-1:0] lk_job,
    output wire [         LANE_W-1:0] lk_lane,
    output wire                       lk_bank,
    output wire [      `LG_WIN_W-1:0] lk_slot,
    output wire [    `LG_TABLE_W-1:0] lk_table,
    output wire                       lk_gen_slot,
    output wire [      `LG_ROW_W-1:0] lk_row,
    output wire [    `LG_BEATS_W-1:0] lk_beats,
    output wire                       win_valid,
    output wire [         LANE_W-1:0] win_lane,
    output wire [      `LG_WIN_W-1:0] win_slot,
    output wire                       win_end,
    output wire [               31:0] win_weight,
    output wire [                5:0] win_offset,
    output wire [   `LG_BAGLEN_W-1:0] win_count,
    output wire [       `LG_EC_W-1:0] win_cause,
    output wire [                1:0] win_resp,
    output wire [      `LG_POS_W-1:0] win_pos,
    output wire                       frm_valid,
    output wire [         LANE_W-1:0] frm_lane,
    output wire [          JOB_W-1:0] frm_job,
    output wire [      `LG_BAG_W-1:0] frm_bag,
    output wire                       frm_bank,
    input  wire [      NUM_LANES-1:0] win_retire,
    input  wire [      NUM_LANES-1:0] lane_stop,
    input  wire [    2*NUM_LANES-1:0] lane_bank_idle,
    input  wire                       lane_free_valid,
    input  wire [         LANE_W-1:0] lane_free_lane
);

    localparam LANES = NUM_LANES;
    localparam RAM_ADDR_W = BLK_W + 2;
    localparam BEAT_W = `LG_ADDR_W - 6;
    localparam ENT_Q_W = NUM_ENTRIES * `LG_QUEUE_W;

    integer b;
    integer l;
    genvar g;

    // Free blocks of the staging pool
    reg  [        NUM_BLOCKS-1:0] ifree_reg;
    reg  [        NUM_BLOCKS-1:0] wfree_reg;

    // Lane wiring
    wire [             LANES-1:0] lane_busy;
    wire [             LANES-1:0] lane_bank;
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
    wire [           LANES*2-1:0] issue_drop;
    wire [             LANES-1:0] issue_emit;
    wire [             LANES-1:0] issue_emit_end;
    wire [             LANES-1:0] issue_stopped;
    wire [             LANES-1:0] issue_held;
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
    wire [             JOB_W-1:0] frame_job;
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

    // Block fill state and data
    wire [  NUM_BLOCKS-1:0] iempty;
    wire [  NUM_BLOCKS-1:0] ifull;
    wire [NUM_BLOCKS*4-1:0] ierr;
    wire [NUM_BLOCKS*8-1:0] iresp;
    wire [  NUM_BLOCKS-1:0] wempty;
    wire [  NUM_BLOCKS-1:0] wfull;
    wire [NUM_BLOCKS*4-1:0] werr;
    wire [NUM_BLOCKS*8-1:0] wresp;
    wire [     ENT_Q_W-1:0] ent_req_queue;
    wire                    off_valid;
    wire [     ENTRY_W-1:0] off_entry;
    wire                    off_part;
    wire [  `LG_DATA_W-1:0] off_data;
    wire [             1:0] off_resp;
    wire [  RAM_ADDR_W-1:0] s0_iaddr;
    wire [  RAM_ADDR_W-1:0] s0_waddr;
    wire [  `LG_DATA_W-1:0] idx_rdata;
    wire [  `LG_DATA_W-1:0] wgt_rdata;
    reg  [  NUM_BLOCKS-1:0] clear_iblk;
    reg  [  NUM_BLOCKS-1:0] clear_wblk;

    lg_index_blocks #(
        .NUM_LANES  (NUM_LANES),
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W),
        .NUM_BLOCKS (NUM_BLOCKS),
        .BLK_W      (BLK_W)
    ) u_blocks (
        .clk           (clk),
        .rst_n         (rst_n),
        .sr_valid      (sr_valid),
        .sr_client     (sr_client),
        .sr_tag        (sr_tag),
        .sr_data       (sr_data),
        .sr_resp       (sr_resp),
        .sr_last       (sr_last),
        .si_req_valid  (si_req_valid),
        .si_req_ready  (si_req_ready),
        .si_req_addr   (si_req_addr),
        .si_req_beats  (si_req_beats),
        .si_req_tag    (si_req_tag),
        .si_req_queue  (si_req_queue),
        .ent_req_valid (ent_req_valid),
        .ent_req_beat  (ent_req_beat),
        .ent_req_len   (ent_req_len),
        .ent_req_off   (ent_req_off),
        .ent_req_part  (ent_req_part),
        .ent_req_wgt   (ent_req_wgt),
        .ent_req_blk   (ent_req_blk),
        .ent_req_queue (ent_req_queue),
        .ent_req_take  (ent_req_take),
        .lane_req_valid(lane_req_valid),
        .lane_req_beat (lane_req_beat),
        .lane_req_len  (lane_req_len),
        .lane_req_wgt  (lane_req_wgt),
        .lane_req_blk  (lane_req_blk),
        .lane_queue    (lane_queue),
        .clear_iblk    (clear_iblk),
        .clear_wblk    (clear_wblk),
        .iblk_empty    (iempty),
        .iblk_full     (ifull),
        .iblk_err      (ierr),
        .iblk_eresp    (iresp),
        .wblk_empty    (wempty),
        .wblk_full     (wfull),
        .wblk_err      (werr),
        .wblk_eresp    (wresp),
        .off_valid     (off_valid),
        .off_entry     (off_entry),
        .off_part      (off_part),
        .off_data      (off_data),
        .off_resp      (off_resp),
        .rd_en         (issue_advance),
        .rd_iaddr      (s0_iaddr),
        .rd_waddr      (s0_waddr),
        .idx_rdata     (idx_rdata),
        .wgt_rdata     (wgt_rdata)
    );

    // Framing
    wire                   frame_go;
    wire [     LANE_W-1:0] f1_lane;
    wire [    ENTRY_W-1:0] f1_entry;
    wire [      JOB_W-1:0] f1_job;
    wire [`LG_QUEUE_W-1:0] f1_queue;
    wire [`LG_TABLE_W-1:0] f1_table;
    wire                   f1_gen_slot;
    wire [           63:0] f1_pad;
    wire [ `LG_ROWS_W-1:0] f1_rows;
    wire [            1:0] f1_oob;
    wire                   f1_wsum;
    wire                   f1_idx64;
    wire [            5:0] f1_base_low;
    wire [            5:0] f1_stride_low;
    wire [           12:0] f1_row_bytes;

    lg_index_frame #(
        .NUM_JOBS (NUM_JOBS),
        .NUM_LANES(NUM_LANES),
        .LANE_W   (LANE_W),
        .JOB_W    (JOB_W),
        .ENTRY_W  (ENTRY_W)
    ) u_frame (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort_valid     (abort_valid),
        .abort_mask      (abort_mask),
        .q_frame_en      (q_frame_en),
        .jctx_valid      (jctx_valid),
        .jctx_job        (jctx_job),
        .jctx_base_low   (jctx_info[`LG_XI_BASE_LO+:6]),
        .jctx_stride_low (jctx_info[`LG_XI_STRIDE_LO+:6]),
        .jctx_dim        (jctx_info[`LG_XI_TBL_DIM+:`LG_DIM_W]),
        .jctx_fmt        (jctx_info[`LG_XI_TBL_FMT+:`LG_FMT_W]),
        .jctx_idx64      (jctx_info[`LG_XI_IDX64]),
        .jctx_pool       (jctx_info[`LG_XI_POOL+:2]),
        .jctx_table      (jctx_info[`LG_XI_TABLE+:`LG_TABLE_W]),
        .jctx_gen_slot   (jctx_info[`LG_XI_GEN_SLOT]),
        .jctx_pad        (jctx_info[`LG_XI_PAD+:64]),
        .jctx_rows       (jctx_info[`LG_XI_TBL_ROWS+:`LG_ROWS_W]),
        .jctx_oob        (jctx_info[`LG_XI_OOB+:2]),
        .job_valid       (job_valid),
        .free_lanes      (~lane_busy),
        .lane_bank       (lane_bank),
        .frame_avail     (frame_avail),
        .frame_entry     (frame_entry),
        .frame_job       (frame_job),
        .sel_dead        (sel_dead),
        .sel_bag         (sel_bag),
        .frame_go        (frame_go),
        .frame_lane      (f1_lane),
        .frame_sel       (f1_entry),
        .frame_job_sel   (f1_job),
        .frame_queue     (f1_queue),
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
        .frm_valid       (frm_valid),
        .frm_lane        (frm_lane),
        .frm_job         (frm_job),
        .frm_bag         (frm_bag),
        .frm_bank        (frm_bank)
    );

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_frame
            assign lane_frame[g] = frame_go && (f1_lane == g[LANE_W-1:0]);
        end
    endgenerate

    // Blocks the framed lane gives up
    wire [   2*BLK_W-1:0] f1_lane_iptr = lane_iptr[f1_lane*2*BLK_W+:2*BLK_W];
    wire [   2*BLK_W-1:0] f1_lane_wptr = lane_wptr[f1_lane*2*BLK_W+:2*BLK_W];
    wire [     BLK_W-1:0] f1_iold = f1_lane_iptr[sel_ia[8]*BLK_W+:BLK_W];
    wire [     BLK_W-1:0] f1_iother = f1_lane_iptr[(!sel_ia[8])*BLK_W+:BLK_W];
    wire [     BLK_W-1:0] f1_wold = f1_lane_wptr[sel_wa[8]*BLK_W+:BLK_W];
    wire [     BLK_W-1:0] f1_wother = f1_lane_wptr[(!sel_wa[8])*BLK_W+:BLK_W];

    // Block releases from lanes, the stage and framing
    reg  [NUM_BLOCKS-1:0] free_iblk;
    reg  [NUM_BLOCKS-1:0] free_wblk;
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

    // Free flags
    always @(posedge clk) begin
        if (!rst_n) begin
            ifree_reg <= {{(NUM_BLOCKS / 2) {1'b0}}, {(NUM_BLOCKS / 2) {1'b1}}};
            wfree_reg <= {{(NUM_BLOCKS / 2) {1'b0}}, {(NUM_BLOCKS / 2) {1'b1}}};
        end else begin
            for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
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

    // Staging pool
    lg_index_stage #(
        .NUM_JOBS   (NUM_JOBS),
        .JOB_W      (JOB_W),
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
        .jctx_valid   (jctx_valid),
        .jctx_job     (jctx_job),
        .jctx_off_base(jctx_info[`LG_XI_OFF_BASE+:`LG_ADDR_W]),
        .jctx_idx_base(jctx_info[`LG_XI_IDX_BASE+:`LG_ADDR_W]),
        .jctx_wgt_base(jctx_info[`LG_XI_WGT_BASE+:`LG_ADDR_W]),
        .jctx_num_idx (jctx_info[`LG_XI_NUM_IDX+:32]),
        .jctx_idx64   (jctx_info[`LG_XI_IDX64]),
        .jctx_pool    (jctx_info[`LG_XI_POOL+:2]),
        .job_valid    (job_valid),
        .q_frame_en   (q_frame_en),
        .stage_q_busy (stage_q_busy),
        .bag_valid    (bag_valid),
        .bag_ready    (bag_ready),
        .bag_job      (bag_job),
        .bag_num      (bag_num),
        .alloc_iblk   (alloc_iblk),
        .alloc_wblk   (alloc_wblk),
        .iblk_empty   (iempty),
        .iblk_full    (ifull),
        .wblk_empty   (wempty),
        .wblk_full    (wfull),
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
        .off_valid    (off_valid),
        .off_entry    (off_entry),
        .off_part     (off_part),
        .off_data     (off_data),
        .off_resp     (off_resp),
        .frame_avail  (frame_avail),
        .frame_entry  (frame_entry),
        .frame_job    (frame_job),
        .sel_entry    (f1_entry),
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
            wire stop_seen = lane_stop[g] && !(frm_valid && (frm_lane == g[LANE_W-1:0]));

            assign lane_kill[g] = lane_busy[g] && (stop_seen ||
                (abort_valid && abort_mask[lane_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W]]));

            wire return_idle = lane_bank_idle[{g[LANE_W-1:0], !lane_bank[g]}];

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
                .busy          (lane_busy[g]),
                .bank          (lane_bank[g]),
                .queue         (lane_queue[g*`LG_QUEUE_W+:`LG_QUEUE_W]),
                .iptr          (lane_iptr[g*2*BLK_W+:2*BLK_W]),
                .wptr          (lane_wptr[g*2*BLK_W+:2*BLK_W]),
                .iblk_empty    (iempty),
                .iblk_full     (ifull),
                .iblk_err      (ierr),
                .iblk_eresp    (iresp),
                .wblk_empty    (wempty),
                .wblk_full     (wfull),
                .wblk_err      (werr),
                .wblk_eresp    (wresp),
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
                .drop          (issue_drop[g*2+:2]),
                .retire        (win_retire[g]),
                .return_idle   (return_idle),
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

    lg_index_issue #(
        .JOB_W    (JOB_W),
        .NUM_LANES(NUM_LANES),
        .LANE_W   (LANE_W)
    ) u_issue (
        .clk             (clk),
        .rst_n           (rst_n),
        .frame           (frame_go),
        .frame_lane      (f1_lane),
        .frame_job       (f1_job),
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
        .lane_bank       (lane_bank),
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
        .drop            (issue_drop),
        .emit            (issue_emit),
        .emit_end        (issue_emit_end),
        .stopped         (issue_stopped),
        .held            (issue_held),
        .lk_valid        (lk_valid),
        .lk_ready        (lk_ready),
        .lk_job          (lk_job),
        .lk_lane         (lk_lane),
        .lk_bank         (lk_bank),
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

    // Lanes freed by lg_output, as each lane keeps it
    reg [LANES-1:0] lane_freed_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            lane_freed_reg <= {LANES{1'b0}};
        end else begin
            for (l = 0; l < LANES; l = l + 1) begin
                if (lane_frame[l]) begin
                    lane_freed_reg[l] <= 1'b0;
                end else if (lane_busy[l] && lane_free_valid && (lane_free_lane == l[LANE_W-1:0])) begin
                    lane_freed_reg[l] <= 1'b1;
                end
            end
        end
    end

    // A stopped lane that has been freed and has no read out and no item in
    // the issue pipeline holds nothing of its queue, so it leaves the busy
    // mask while it still waits for the bank it returns to. That bank can
    // wait on other queues' traffic, and it matters only for the next frame.
    reg [LANES-1:0] lane_quiet;
    always @(*) begin
        for (l = 0; l < LANES; l = l + 1) begin
            lane_quiet[l] = lane_busy[l] && issue_stopped[l] && lane_freed_reg[l] && !issue_held[l] &&
                (iempty[lane_iptr[l*2*BLK_W+:BLK_W]] || ifull[lane_iptr[l*2*BLK_W+:BLK_W]]) &&
                (iempty[lane_iptr[l*2*BLK_W+BLK_W+:BLK_W]] || ifull[lane_iptr[l*2*BLK_W+BLK_W+:BLK_W]]) &&
                (wempty[lane_wptr[l*2*BLK_W+:BLK_W]] || wfull[lane_wptr[l*2*BLK_W+:BLK_W]]) &&
                (wempty[lane_wptr[l*2*BLK_W+BLK_W+:BLK_W]] || wfull[lane_wptr[l*2*BLK_W+BLK_W+:BLK_W]]);
        end
    end

    // Queues held
    reg [`LG_NUM_QUEUES-1:0] lane_q_mask;
    always @(*) begin
        lane_q_mask = {`LG_NUM_QUEUES{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
            if (lane_busy[l] && !lane_quiet[l]) begin
                lane_q_mask[lane_queue[l*`LG_QUEUE_W+:`LG_QUEUE_W]] = 1'b1;
            end
        end
    end
    assign index_q_busy = stage_q_busy | lane_q_mask;

endmodule
