// Cover checker binds, compiled into coverage builds only

// The lane flags are read by name inside lg_index
bind lg_top lg_cover_chk u_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort_valid  (abort_valid),
    .abort_mask   (abort_mask),
    .abort_active (abort_active),
    .output_q_busy(output_q_busy),
    .lane_busy    (u_index.lane_busy),
    .lane_queue   (u_index.lane_queue),
    .lane_done    ({u_index.g_lane[7].u_lane.done_reg, u_index.g_lane[6].u_lane.done_reg, u_index.g_lane[5].u_lane.done_reg, u_index.g_lane[4].u_lane.done_reg, u_index.g_lane[3].u_lane.done_reg, u_index.g_lane[2].u_lane.done_reg, u_index.g_lane[1].u_lane.done_reg, u_index.g_lane[0].u_lane.done_reg}),
    .lane_ended   ({u_index.g_lane[7].u_lane.ended_reg, u_index.g_lane[6].u_lane.ended_reg, u_index.g_lane[5].u_lane.ended_reg, u_index.g_lane[4].u_lane.ended_reg, u_index.g_lane[3].u_lane.ended_reg, u_index.g_lane[2].u_lane.ended_reg, u_index.g_lane[1].u_lane.ended_reg, u_index.g_lane[0].u_lane.ended_reg}),
    .lane_stopped ({u_index.g_lane[7].u_lane.stopped_reg, u_index.g_lane[6].u_lane.stopped_reg, u_index.g_lane[5].u_lane.stopped_reg, u_index.g_lane[4].u_lane.stopped_reg, u_index.g_lane[3].u_lane.stopped_reg, u_index.g_lane[2].u_lane.stopped_reg, u_index.g_lane[1].u_lane.stopped_reg, u_index.g_lane[0].u_lane.stopped_reg}),
    .lane_freed   ({u_index.g_lane[7].u_lane.freed_reg, u_index.g_lane[6].u_lane.freed_reg, u_index.g_lane[5].u_lane.freed_reg, u_index.g_lane[4].u_lane.freed_reg, u_index.g_lane[3].u_lane.freed_reg, u_index.g_lane[2].u_lane.freed_reg, u_index.g_lane[1].u_lane.freed_reg, u_index.g_lane[0].u_lane.freed_reg}),
    .track_commit (u_track.commit),
    .track_update (u_track.s3_update_reg),
    .track_merge  (u_track.s3_merge_reg),
    .track_hazard (u_track.s3_hazard),
    .track_target (u_track.s3_target),
    .track_waiting(u_track.e_waiting),
    .table_refcnt (u_regs.u_tables.tbl_refcnt),
    .table_live   (u_regs.u_tables.live_reg),
    .flip_valid   (u_regs.u_tables.flip_valid),
    .flip_table   (u_regs.u_tables.flip_table),
    .jctx_valid   (jctx_valid),
    .jctx_info    (jctx_info),
    .axis_tvalid  (m_axis_tvalid),
    .axis_tready  (m_axis_tready)
);

// Builds without lg_update have no instance of this
bind lg_update_slots lg_cover_update_chk u_cover_update_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_busy(busy_reg)
);
