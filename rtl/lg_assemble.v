`include "lg_defines.vh"

module lg_assemble #(
    parameter NUM_JOBS  = `LG_NUM_JOBS,
    parameter JOB_W     = `LG_JOB_W,
    parameter WIN_SLOTS = `LG_WIN_SLOTS,
    parameter WIN_W     = `LG_WIN_W
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      abort_valid,
    input  wire [                `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [                `LG_NUM_QUEUES-1:0] assemble_q_busy,
    input  wire [             NUM_JOBS*`LG_JI_W-1:0] job_info,
    input  wire [               `LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire [               `LG_NUM_ENTRIES-1:0] entry_nofill,
    input  wire                                      l0_valid,
    input  wire [                   `LG_ENTRY_W-1:0] l0_entry,
    input  wire [               `LG_LAND_ADDR_W-1:0] l0_addr,
    input  wire [                    `LG_DATA_W-1:0] l0_data,
    input  wire [                               1:0] l0_resp,
    input  wire [                   `LG_BEATS_W-1:0] l0_beats,
    input  wire                                      l1_valid,
    input  wire [                   `LG_ENTRY_W-1:0] l1_entry,
    input  wire [               `LG_LAND_ADDR_W-1:0] l1_addr,
    input  wire [                    `LG_DATA_W-1:0] l1_data,
    input  wire [                               1:0] l1_resp,
    input  wire [                   `LG_BEATS_W-1:0] l1_beats,
    input  wire                                      lc_valid,
    output wire                                      lc_ready,
    input  wire [                   `LG_ENTRY_W-1:0] lc_entry,
    input  wire [               `LG_LAND_ADDR_W-1:0] lc_addr,
    input  wire                                      lc_pair,
    input  wire [                  2*`LG_DATA_W-1:0] lc_data,
    input  wire [                               1:0] lc_resp,
    input  wire [                   `LG_BEATS_W-1:0] lc_beats,
    input  wire                                      drop_valid,
    input  wire [                   `LG_ENTRY_W-1:0] drop_entry,
    input  wire [                   `LG_BEATS_W-1:0] drop_beats,
    input  wire [                   `LG_BEATS_W-1:0] drop_total,
    output wire                                      ld_valid,
    output wire [                   `LG_ENTRY_W-1:0] ld_entry,
    output wire                                      ld_error,
    output wire [                               1:0] ld_resp,
    input  wire                                      ld_ready,
    input  wire                                      wk_valid,
    output wire                                      wk_ready,
    input  wire [                  `LG_WAITER_W-1:0] wk_waiter,
    input  wire [                   `LG_ENTRY_W-1:0] wk_entry,
    input  wire [                   `LG_CHUNK_W-1:0] wk_chunk,
    input  wire                                      wk_error,
    input  wire [                               1:0] wk_resp,
    output wire                                      dd_valid,
    output wire [                   `LG_ENTRY_W-1:0] dd_entry,
    input  wire                                      win_valid,
    input  wire [                    `LG_LANE_W-1:0] win_lane,
    input  wire [                         WIN_W-1:0] win_slot,
    input  wire                                      win_end,
    input  wire [                              31:0] win_weight,
    input  wire [                               5:0] win_offset,
    input  wire [                  `LG_BAGLEN_W-1:0] win_count,
    input  wire [                      `LG_EC_W-1:0] win_cause,
    input  wire [                               1:0] win_resp,
    input  wire [                     `LG_POS_W-1:0] win_pos,
    input  wire                                      ul_valid,
    input  wire                                      ul_ready,
    input  wire [                   `LG_USLOT_W-1:0] ul_slot,
    input  wire [                         JOB_W-1:0] ul_job,
    input  wire [                     `LG_ROW_W-1:0] ul_row,
    input  wire                                      frm_valid,
    input  wire [                    `LG_LANE_W-1:0] frm_lane,
    input  wire [                         JOB_W-1:0] frm_job,
    input  wire                                      frm_bank,
    input  wire [                     `LG_BAG_W-1:0] frm_bag,
    output wire [                 `LG_NUM_LANES-1:0] win_retire,
    output wire [                 `LG_NUM_LANES-1:0] lane_stop,
    output wire [               2*`LG_NUM_LANES-1:0] lane_bank_idle,
    output wire                                      dl_valid,
    input  wire                                      dl_ready,
    output wire [                    `LG_LANE_W-1:0] dl_lane,
    output wire [                         JOB_W-1:0] dl_job,
    output wire                                      dl_update,
    output wire [                   `LG_USLOT_W-1:0] dl_uslot,
    output wire [                   `LG_GROUP_W-1:0] dl_group,
    output wire                                      dl_half,
    output wire [                     `LG_LANES-1:0] dl_mask,
    output wire                                      dl_first,
    output wire                                      dl_last,
    output wire [                     `LG_FMT_W-1:0] dl_fmt,
    output wire [              `LG_CHUNK_DATA_W-1:0] dl_data,
    output wire [                              31:0] dl_weight,
    output wire [                              31:0] dl_scale,
    output wire [                              31:0] dl_bias,
    output wire                                      dl_end,
    output wire [                  `LG_BAGLEN_W-1:0] dl_count,
    output wire [                      `LG_EC_W-1:0] dl_cause,
    output wire [                               1:0] dl_resp,
    output wire [                     `LG_POS_W-1:0] dl_pos,
    input  wire [`LG_NUM_LANES*`LG_NUM_GROUPS*2-1:0] acc_busy,
    output wire                                      l0_hold,
    output wire                                      l1_hold
);

    wire [              7:0] bank_rd_en;
    wire [          8*7-1:0] bank_rd_row;
    wire [ 8*`LG_DATA_W-1:0] bank_rd_data;

    wire [`LG_NUM_LANES-1:0] lane_ready;
    wire                     sel_valid;
    wire                     sel_update;
    wire [  `LG_USLOT_W-1:0] sel_uslot;
    wire                     update_ready;
    wire [              1:0] sel_kind;
    wire [   `LG_LANE_W-1:0] sel_lane;
    wire [        WIN_W-1:0] sel_slot;
    wire [        JOB_W-1:0] sel_job;
    wire [    `LG_FMT_W-1:0] sel_fmt;
    wire [    `LG_DIM_W-1:0] sel_dim;
    wire                     sel_first;
    wire                     sel_has_entry;
    wire [ `LG_BAGLEN_W-1:0] sel_count;
    wire [     `LG_EC_W-1:0] sel_cause;
    wire [              1:0] sel_resp;
    wire [    `LG_POS_W-1:0] sel_pos;
    wire [  `LG_ENTRY_W-1:0] slot_entry;
    wire [  `LG_CHUNK_W-1:0] slot_chunk;
    wire [              1:0] slot_resp;
    wire [             31:0] slot_weight;
    wire [              5:0] slot_offset;
    wire                     done_valid;
    wire                     stale_valid;
    wire                     stale_ready;
    wire [  `LG_ENTRY_W-1:0] stale_entry;
    wire [   `LG_LANE_W-1:0] done_lane;
    wire [        WIN_W-1:0] done_slot;

    lg_assemble_land u_land (
        .clk         (clk),
        .rst_n       (rst_n),
        .entry_orphan(entry_orphan),
        .l0_valid    (l0_valid),
        .l0_entry    (l0_entry),
        .l0_addr     (l0_addr),
        .l0_data     (l0_data),
        .l0_resp     (l0_resp),
        .l0_beats    (l0_beats),
        .l0_hold     (l0_hold),
        .l1_valid    (l1_valid),
        .l1_entry    (l1_entry),
        .l1_addr     (l1_addr),
        .l1_data     (l1_data),
        .l1_resp     (l1_resp),
        .l1_beats    (l1_beats),
        .l1_hold     (l1_hold),
        .lc_valid    (lc_valid),
        .lc_ready    (lc_ready),
        .lc_entry    (lc_entry),
        .lc_addr     (lc_addr),
        .lc_pair     (lc_pair),
        .lc_data     (lc_data),
        .lc_resp     (lc_resp),
        .lc_beats    (lc_beats),
        .drop_valid  (drop_valid),
        .drop_entry  (drop_entry),
        .drop_beats  (drop_beats),
        .drop_total  (drop_total),
        .ld_valid    (ld_valid),
        .ld_entry    (ld_entry),
        .ld_error    (ld_error),
        .ld_resp     (ld_resp),
        .ld_ready    (ld_ready),
        .bank_rd_en  (bank_rd_en),
        .bank_rd_row (bank_rd_row),
        .bank_rd_data(bank_rd_data)
    );

    lg_assemble_window #(
        .NUM_JOBS (NUM_JOBS),
        .JOB_W    (JOB_W),
        .WIN_SLOTS(WIN_SLOTS),
        .WIN_W    (WIN_W)
    ) u_window (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .assemble_q_busy(assemble_q_busy),
        .job_info       (job_info),
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bank       (frm_bank),
        .win_valid      (win_valid),
        .win_lane       (win_lane),
        .win_slot       (win_slot),
        .win_end        (win_end),
        .win_weight     (win_weight),
        .win_offset     (win_offset),
        .win_count      (win_count),
        .win_cause      (win_cause),
        .win_resp       (win_resp),
        .win_pos        (win_pos),
        .ul_valid       (ul_valid),
        .ul_ready       (ul_ready),
        .ul_slot        (ul_slot),
        .ul_job         (ul_job),
        .ul_row_low     (ul_row[5:0]),
        .wk_valid       (wk_valid),
        .wk_ready       (wk_ready),
        .wk_waiter      (wk_waiter),
        .wk_entry       (wk_entry),
        .wk_chunk       (wk_chunk),
        .wk_error       (wk_error),
        .wk_resp        (wk_resp),
        .win_retire     (win_retire),
        .lane_stop      (lane_stop),
        .lane_bank_idle (lane_bank_idle),
        .out_valid      (dl_valid),
        .out_lane       (dl_lane),
        .out_update     (dl_update),
        .lane_ready     (lane_ready),
        .update_ready   (update_ready),
        .sel_valid      (sel_valid),
        .sel_update     (sel_update),
        .sel_uslot      (sel_uslot),
        .sel_kind       (sel_kind),
        .sel_lane       (sel_lane),
        .sel_slot       (sel_slot),
        .drop_valid     (stale_valid),
        .drop_ready     (stale_ready),
        .drop_entry     (stale_entry),
        .sel_job        (sel_job),
        .sel_fmt        (sel_fmt),
        .sel_dim        (sel_dim),
        .sel_first      (sel_first),
        .sel_has_entry  (sel_has_entry),
        .sel_count      (sel_count),
        .sel_cause      (sel_cause),
        .sel_resp       (sel_resp),
        .sel_pos        (sel_pos),
        .slot_entry     (slot_entry),
        .slot_chunk     (slot_chunk),
        .slot_resp      (slot_resp),
        .slot_weight    (slot_weight),
        .slot_offset    (slot_offset),
        .done_valid     (done_valid),
        .done_lane      (done_lane),
        .done_slot      (done_slot)
    );

    lg_assemble_deliver #(
        .JOB_W(JOB_W),
        .WIN_W(WIN_W)
    ) u_deliver (
        .clk          (clk),
        .rst_n        (rst_n),
        .sel_valid    (sel_valid),
        .sel_update   (sel_update),
        .sel_uslot    (sel_uslot),
        .sel_kind     (sel_kind),
        .sel_lane     (sel_lane),
        .sel_slot     (sel_slot),
        .sel_job      (sel_job),
        .sel_fmt      (sel_fmt),
        .sel_dim      (sel_dim),
        .sel_first    (sel_first),
        .sel_has_entry(sel_has_entry),
        .sel_count    (sel_count),
        .sel_cause    (sel_cause),
        .sel_resp     (sel_resp),
        .sel_pos      (sel_pos),
        .lane_ready   (lane_ready),
        .update_ready (update_ready),
        .slot_entry   (slot_entry),
        .slot_chunk   (slot_chunk),
        .slot_resp    (slot_resp),
        .slot_weight  (slot_weight),
        .slot_offset  (slot_offset),
        .acc_busy     (acc_busy),
        .done_valid   (done_valid),
        .done_lane    (done_lane),
        .done_slot    (done_slot),
        .bank_rd_en   (bank_rd_en),
        .bank_rd_row  (bank_rd_row),
        .bank_rd_data (bank_rd_data),
        .dl_valid     (dl_valid),
        .dl_ready     (dl_ready),
        .dl_lane      (dl_lane),
        .dl_job       (dl_job),
        .dl_update    (dl_update),
        .dl_uslot     (dl_uslot),
        .dl_group     (dl_group),
        .dl_half      (dl_half),
        .dl_mask      (dl_mask),
        .dl_first     (dl_first),
        .dl_last      (dl_last),
        .dl_fmt       (dl_fmt),
        .dl_data      (dl_data),
        .dl_weight    (dl_weight),
        .dl_scale     (dl_scale),
        .dl_bias      (dl_bias),
        .dl_end       (dl_end),
        .dl_count     (dl_count),
        .dl_cause     (dl_cause),
        .dl_resp      (dl_resp),
        .dl_pos       (dl_pos),
        .drop_valid   (stale_valid),
        .drop_ready   (stale_ready),
        .drop_entry   (stale_entry),
        .dd_valid     (dd_valid),
        .dd_entry     (dd_entry)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // Cache eligibility, the bag number and the row above its low six bits
    // are not needed for assembly
    wire unused_assemble = (^entry_nofill) ^ (^frm_bag) ^ (^ul_row[`LG_ROW_W-1:6]);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
