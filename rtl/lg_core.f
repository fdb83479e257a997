-f rtl/lg_common.f
rtl/lg_regs.v
rtl/lg_regs_tables.v
rtl/lg_reconf.v
rtl/lg_queue_fetch.v
rtl/lg_queue_admit.v
rtl/lg_queue_jobs.v
rtl/lg_queue_cmpl.v
rtl/lg_queue.v
rtl/lg_index_stage.v
rtl/lg_index_lane.v
rtl/lg_index_issue.v
rtl/lg_index_blocks.v
rtl/lg_index_frame.v
rtl/lg_index.v
rtl/lg_track_pick.v
rtl/lg_track_entries.v
rtl/lg_track_ring.v
rtl/lg_track_walk.v
rtl/lg_track_front.v
rtl/lg_track.v
rtl/lg_fetch_port.v
rtl/lg_fetch.v
rtl/lg_assemble_land.v
rtl/lg_assemble_window.v
rtl/lg_assemble_deliver.v
rtl/lg_assemble.v
rtl/lg_convert.v
rtl/lg_reduce_lane.v
rtl/lg_reduce_readout.v
rtl/lg_reduce.v
rtl/lg_output_addr.v
rtl/lg_output_pack.v
rtl/lg_output_rec.v
rtl/lg_output_resp.v
rtl/lg_output_stream.v
rtl/lg_output_write.v
rtl/lg_output.v
rtl/lg_top.v
