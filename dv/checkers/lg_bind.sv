// Checker binds for the top-level testbench
bind lg_top lg_axi_rd_chk #(
    .PORT(1'b0)
) u_rd0_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_rd0_arvalid),
    .arready(m_axi_rd0_arready),
    .arid   (m_axi_rd0_arid),
    .araddr (m_axi_rd0_araddr),
    .arlen  (m_axi_rd0_arlen),
    .arsize (m_axi_rd0_arsize),
    .arburst(m_axi_rd0_arburst),
    .arcache(m_axi_rd0_arcache),
    .arprot (m_axi_rd0_arprot),
    .rvalid (m_axi_rd0_rvalid),
    .rready (m_axi_rd0_rready),
    .rid    (m_axi_rd0_rid),
    .rresp  (m_axi_rd0_rresp),
    .rlast  (m_axi_rd0_rlast)
);

bind lg_top lg_axi_rd_chk #(
    .PORT(1'b1)
) u_rd1_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_rd1_arvalid),
    .arready(m_axi_rd1_arready),
    .arid   (m_axi_rd1_arid),
    .araddr (m_axi_rd1_araddr),
    .arlen  (m_axi_rd1_arlen),
    .arsize (m_axi_rd1_arsize),
    .arburst(m_axi_rd1_arburst),
    .arcache(m_axi_rd1_arcache),
    .arprot (m_axi_rd1_arprot),
    .rvalid (m_axi_rd1_rvalid),
    .rready (m_axi_rd1_rready),
    .rid    (m_axi_rd1_rid),
    .rresp  (m_axi_rd1_rresp),
    .rlast  (m_axi_rd1_rlast)
);

bind lg_top lg_axi_wr_chk u_wr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_wr_awvalid),
    .awready(m_axi_wr_awready),
    .awid   (m_axi_wr_awid),
    .awaddr (m_axi_wr_awaddr),
    .awlen  (m_axi_wr_awlen),
    .awsize (m_axi_wr_awsize),
    .awburst(m_axi_wr_awburst),
    .awcache(m_axi_wr_awcache),
    .awprot (m_axi_wr_awprot),
    .wvalid (m_axi_wr_wvalid),
    .wready (m_axi_wr_wready),
    .wdata  (m_axi_wr_wdata),
    .wstrb  (m_axi_wr_wstrb),
    .wlast  (m_axi_wr_wlast),
    .bvalid (m_axi_wr_bvalid),
    .bready (m_axi_wr_bready),
    .bid    (m_axi_wr_bid),
    .bresp  (m_axi_wr_bresp)
);

bind lg_top lg_axil_chk u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .irq    (irq)
);

bind lg_top lg_axis_chk u_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tkeep (m_axis_tkeep),
    .tlast (m_axis_tlast),
    .tuser (m_axis_tuser)
);

bind lg_top lg_top_inv_chk u_inv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd0_arvalid(m_axi_rd0_arvalid),
    .rd0_arready(m_axi_rd0_arready),
    .rd0_rvalid (m_axi_rd0_rvalid),
    .rd0_rready (m_axi_rd0_rready),
    .rd0_rlast  (m_axi_rd0_rlast),
    .rd1_arvalid(m_axi_rd1_arvalid),
    .rd1_arready(m_axi_rd1_arready),
    .rd1_rvalid (m_axi_rd1_rvalid),
    .rd1_rready (m_axi_rd1_rready),
    .rd1_rlast  (m_axi_rd1_rlast),
    .awvalid    (m_axi_wr_awvalid),
    .awready    (m_axi_wr_awready),
    .awid       (m_axi_wr_awid),
    .wvalid     (m_axi_wr_wvalid),
    .wready     (m_axi_wr_wready),
    .wdata      (m_axi_wr_wdata),
    .wstrb      (m_axi_wr_wstrb),
    .wlast      (m_axi_wr_wlast),
    .bvalid     (m_axi_wr_bvalid),
    .bready     (m_axi_wr_bready),
    .tvalid     (m_axis_tvalid),
    .tready     (m_axis_tready),
    .tlast      (m_axis_tlast),
    .tuser      (m_axis_tuser)
);

bind lg_top lg_lane_bag_chk u_lane_bag_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frm_valid  (frm_valid),
    .frm_lane   (frm_lane),
    .dl_valid   (dl_valid),
    .dl_ready   (dl_ready),
    .dl_lane    (dl_lane),
    .dl_update  (dl_update),
    .cv_valid   (cv_valid),
    .cv_ready   (cv_ready),
    .cv_lane    (cv_lane),
    .cv_update  (cv_update),
    .cv_end     (cv_end),
    .reduce_drop(u_reduce.in_drop)
);

bind lg_top lg_update_row_chk u_update_row_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .uslot_ready(uslot_ready),
    .dl_valid   (dl_valid),
    .dl_update  (dl_update),
    .dl_end     (dl_end),
    .dl_uslot   (dl_uslot),
    .cv_valid   (cv_valid),
    .cv_update  (cv_update),
    .cv_end     (cv_end),
    .cv_uslot   (cv_uslot)
);

// Pool state by name, checked by the host once the engine is idle. Every
// name here is present in all four builds.
bind lg_top lg_pool_chk u_pool_chk (
    .track_live     (u_track.e_live),
    .free_chunks    (u_track.free_chunks),
    .port0_node_free(u_fetch.u_port0.node_free_reg),
    .port1_node_free(u_fetch.u_port1.node_free_reg),
    .port0_id_count (u_fetch.u_port0.id_count_reg),
    .port1_id_count (u_fetch.u_port1.id_count_reg),
    .index_free     (u_index.ifree_reg),
    .weight_free    (u_index.wfree_reg),
    .stage_valid    (u_index.u_stage.valid_reg),
    .track_q_busy   (track_q_busy),
    .fetch_q_busy   (fetch_q_busy),
    .index_q_busy   (index_q_busy),
    .assemble_q_busy(assemble_q_busy),
    .reduce_q_busy  (reduce_q_busy),
    .output_q_busy  (output_q_busy),
    .update_q_busy  (update_q_busy),
    .queue_q_busy   (queue_q_busy),
    .hazard_valid   (haz_valid),
    .job_busy       (q_job_busy),
    .lane_bank_idle (lane_bank_idle)
);

bind lg_fifo lg_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

// The update unit's control half; builds without lg_update have no instance
bind lg_update_ctl lg_update_chk u_update_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc            (alloc),
    .alloc_slot       (slot_pick),
    .alloc_key        (ix_key),
    .sd_start_valid   (sd_start_valid),
    .sd_start_slot    (sd_start_slot),
    .haz_take_valid   (haz_take_valid),
    .haz_take_slot    (haz_take_slot),
    .haz_write_ok     (haz_write_ok),
    .haz_release_valid(haz_release_valid),
    .haz_release_slot (haz_release_slot),
    .ul_valid         (ul_valid),
    .ul_ready         (ul_ready),
    .ul_slot          (ul_slot),
    .ul_job           (ul_job),
    .ul_table         (ul_table),
    .ul_gen_slot      (ul_gen_slot),
    .ul_row           (ul_row),
    .ul_beats         (ul_beats),
    .su_req_valid     (su_req_valid),
    .su_req_ready     (su_req_ready),
    .su_req_addr      (su_req_addr),
    .su_req_beats     (su_req_beats),
    .su_req_tag       (su_req_tag),
    .uinv_valid       (uinv_valid),
    .uinv_ready       (uinv_ready),
    .uinv_table       (uinv_table),
    .uinv_slot        (uinv_slot),
    .uinv_row         (uinv_row),
    .ue_valid         (ue_valid),
    .ue_ready         (ue_ready),
    .ue_job           (ue_job),
    .ue_pos           (ue_pos),
    .ue_cause         (ue_cause),
    .uw_valid         (uw_valid),
    .uw_ready         (uw_ready),
    .uw_addr          (uw_addr),
    .uw_beats         (uw_beats),
    .uw_last          (uw_last),
    .sd_write_valid   (sd_write_valid),
    .sd_write_ready   (sd_write_ready),
    .sd_write_slot    (sd_write_slot),
    .dw_valid         (dw_valid),
    .dw_ready         (dw_ready),
    .dw_last          (dw_last),
    .sd_cancel_valid  (sd_cancel_valid),
    .sd_cancel_slot   (sd_cancel_slot),
    .cv_valid         (cv_valid),
    .cv_update        (cv_update),
    .cv_ready_update  (cv_ready_update),
    .cv_uslot         (cv_uslot),
    .cv_last          (cv_last),
    .cv_end           (cv_end),
    .sent_valid       (sent_valid),
    .sent_slot        (sent_slot),
    .sent_final       (sent_final),
    .bdone_valid      (bdone_valid),
    .bdone_slot       (bdone_slot),
    .ujob_done_valid  (ujob_done_valid),
    .ujob_done_count  (ujob_done_count),
    .ujob_done_errors (ujob_done_errors)
);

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

bind lg_queue lg_ujob_chk u_ujob_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ujob_valid(ujob_valid),
    .ujob_ready(ujob_ready),
    .ujob_job  (ujob_job)
);

