`include "lg_defines.vh"

// Assertions for lg_index, bound into every instance
module lg_index_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     bag_valid,
    input logic                     bag_ready,
    input logic                     si_req_valid,
    input logic                     si_req_ready,
    input logic [   `LG_ADDR_W-1:0] si_req_addr,
    input logic [  `LG_BEATS_W-1:0] si_req_beats,
    input logic [ `LG_SR_TAG_W-1:0] si_req_tag,
    input logic                     lk_valid,
    input logic                     lk_ready,
    input logic [    `LG_JOB_W-1:0] lk_job,
    input logic [   `LG_LANE_W-1:0] lk_lane,
    input logic [    `LG_WIN_W-1:0] lk_slot,
    input logic [    `LG_ROW_W-1:0] lk_row,
    input logic [  `LG_BEATS_W-1:0] lk_beats,
    input logic                     win_valid,
    input logic [   `LG_LANE_W-1:0] win_lane,
    input logic [    `LG_WIN_W-1:0] win_slot,
    input logic                     win_end,
    input logic                     frm_valid,
    input logic [   `LG_LANE_W-1:0] frm_lane,
    input logic [`LG_NUM_LANES-1:0] lane_busy,
    input logic [             31:0] ifree,
    input logic [             31:0] wfree,
    input logic [             31:0] iempty,
    input logic [             31:0] ifull,
    input logic [             15:0] entry_valid,
    input logic                     rsp_idx,
    input logic                     rsp_wgt,
    input logic [              4:0] rsp_blk,
    input logic [             31:0] wempty,
    input logic [             31:0] wfull,
    input logic                     frm_bank,
    input logic [`LG_NUM_LANES*2-1:0] lane_bank_idle,
    input logic [  `LG_NUM_LANES-1:0] lane_stopped
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    // Handshakes hold their payload. A lookup of a lane that has stopped is
    // withdrawn instead, so that the lane never waits for the tracker.
    a_lk_stable :
    assert property (lk_valid && !lk_ready |=> lk_valid && $stable({lk_job, lk_lane, lk_slot, lk_row, lk_beats}) ||
        !lk_valid && lane_stopped[$past(lk_lane)]);
    a_lk_not_stopped :
    assert property (lk_valid |-> !lane_stopped[lk_lane]);
    a_req_stable :
    assert property (si_req_valid && !si_req_ready |=> si_req_valid && $stable(
        {si_req_addr, si_req_beats, si_req_tag}
    ));

    // Stream reads are aligned, 1 to 8 beats and inside one 4 KB page
    a_req_shape :
    assert property (si_req_valid |-> si_req_addr[5:0] == 6'd0 && si_req_beats >= 1 &&
        si_req_beats <= 8 && ({6'd0, si_req_addr[11:6]} + {6'd0, si_req_beats} <= 13'd64));

    // A row slot opens exactly with its lookup
    a_win_with_lookup :
    assert property (win_valid && !win_end |-> lk_valid && lk_ready && lk_lane == win_lane && lk_slot == win_slot);
    a_lookup_with_win :
    assert property (lk_valid && lk_ready |-> win_valid && !win_end);

    // Framing only into a free lane
    logic [`LG_NUM_LANES-1:0] lane_busy_before;
    always_ff @(posedge clk) lane_busy_before <= lane_busy;
    a_frame_free_lane :
    assert property (frm_valid |-> !lane_busy_before[frm_lane]);

    // A lane moves only into a bank with no waiters outstanding
    logic [`LG_NUM_LANES*2-1:0] bank_idle_before;
    always_ff @(posedge clk) bank_idle_before <= lane_bank_idle;
    a_frame_bank_idle :
    assert property (frm_valid |-> bank_idle_before[{frm_lane, frm_bank}]);

    // Free blocks match free pool entries, so a grant always finds its blocks
    a_pool_count :
    assert property ($countones(
        ifree
    ) == 16 - $countones(
        entry_valid
    ) && $countones(
        wfree
    ) == 16 - $countones(
        entry_valid
    ));
    a_ready_has_block :
    assert property (bag_valid && bag_ready |-> ifree != 0 && wfree != 0);

    // Data lands only in a block waiting for it
    a_land_pending_i :
    assert property (rsp_idx |-> !iempty[rsp_blk] && !ifull[rsp_blk]);
    a_land_pending_w :
    assert property (rsp_wgt |-> !wempty[rsp_blk] && !wfull[rsp_blk]);
    a_state_code :
    assert property ((iempty & ifull) == 0 && (wempty & wfull) == 0);

endmodule

bind lg_index lg_index_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .bag_valid   (bag_valid),
    .bag_ready   (bag_ready),
    .si_req_valid(si_req_valid),
    .si_req_ready(si_req_ready),
    .si_req_addr (si_req_addr),
    .si_req_beats(si_req_beats),
    .si_req_tag  (si_req_tag),
    .lk_valid    (lk_valid),
    .lk_ready    (lk_ready),
    .lk_job      (lk_job),
    .lk_lane     (lk_lane),
    .lk_slot     (lk_slot),
    .lk_row      (lk_row),
    .lk_beats    (lk_beats),
    .win_valid   (win_valid),
    .win_lane    (win_lane),
    .win_slot    (win_slot),
    .win_end     (win_end),
    .frm_valid   (frm_valid),
    .frm_lane    (frm_lane),
    .lane_busy   (lane_busy),
    .ifree       (ifree_reg),
    .wfree       (wfree_reg),
    .iempty      (u_blocks.iempty_reg),
    .ifull       (u_blocks.ifull_reg),
    .entry_valid (u_stage.valid_reg),
    .rsp_idx     (u_blocks.rsp_idx),
    .rsp_wgt     (u_blocks.rsp_wgt),
    .rsp_blk     (u_blocks.rsp_blk),
    .wempty      (u_blocks.wempty_reg),
    .wfull       (u_blocks.wfull_reg),
    .frm_bank    (frm_bank),
    .lane_bank_idle(lane_bank_idle),
    .lane_stopped(u_issue.stop_reg)
);
