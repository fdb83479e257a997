`include "lg_defines.vh"

module lg_top (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [  `LG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                  2:0] s_axil_awprot,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [  `LG_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`LG_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [                  1:0] s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [  `LG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                  2:0] s_axil_arprot,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [  `LG_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    output wire                         irq,
    output wire                         m_axi_rd0_arvalid,
    input  wire                         m_axi_rd0_arready,
    output wire [      `LG_RD_ID_W-1:0] m_axi_rd0_arid,
    output wire [       `LG_ADDR_W-1:0] m_axi_rd0_araddr,
    output wire [                  7:0] m_axi_rd0_arlen,
    output wire [                  2:0] m_axi_rd0_arsize,
    output wire [                  1:0] m_axi_rd0_arburst,
    output wire [                  3:0] m_axi_rd0_arcache,
    output wire [                  2:0] m_axi_rd0_arprot,
    input  wire                         m_axi_rd0_rvalid,
    output wire                         m_axi_rd0_rready,
    input  wire [      `LG_RD_ID_W-1:0] m_axi_rd0_rid,
    input  wire [       `LG_DATA_W-1:0] m_axi_rd0_rdata,
    input  wire [                  1:0] m_axi_rd0_rresp,
    input  wire                         m_axi_rd0_rlast,
    output wire                         m_axi_rd1_arvalid,
    input  wire                         m_axi_rd1_arready,
    output wire [      `LG_RD_ID_W-1:0] m_axi_rd1_arid,
    output wire [       `LG_ADDR_W-1:0] m_axi_rd1_araddr,
    output wire [                  7:0] m_axi_rd1_arlen,
    output wire [                  2:0] m_axi_rd1_arsize,
    output wire [                  1:0] m_axi_rd1_arburst,
    output wire [                  3:0] m_axi_rd1_arcache,
    output wire [                  2:0] m_axi_rd1_arprot,
    input  wire                         m_axi_rd1_rvalid,
    output wire                         m_axi_rd1_rready,
    input  wire [      `LG_RD_ID_W-1:0] m_axi_rd1_rid,
    input  wire [       `LG_DATA_W-1:0] m_axi_rd1_rdata,
    input  wire [                  1:0] m_axi_rd1_rresp,
    input  wire                         m_axi_rd1_rlast,
    output wire                         m_axi_wr_awvalid,
    input  wire                         m_axi_wr_awready,
    output wire [      `LG_WR_ID_W-1:0] m_axi_wr_awid,
    output wire [       `LG_ADDR_W-1:0] m_axi_wr_awaddr,
    output wire [                  7:0] m_axi_wr_awlen,
    output wire [                  2:0] m_axi_wr_awsize,
    output wire [                  1:0] m_axi_wr_awburst,
    output wire [                  3:0] m_axi_wr_awcache,
    output wire [                  2:0] m_axi_wr_awprot,
    output wire                         m_axi_wr_wvalid,
    input  wire                         m_axi_wr_wready,
    output wire [       `LG_DATA_W-1:0] m_axi_wr_wdata,
    output wire [       `LG_STRB_W-1:0] m_axi_wr_wstrb,
    output wire                         m_axi_wr_wlast,
    input  wire                         m_axi_wr_bvalid,
    output wire                         m_axi_wr_bready,
    input  wire [      `LG_WR_ID_W-1:0] m_axi_wr_bid,
    input  wire [                  1:0] m_axi_wr_bresp,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [       `LG_DATA_W-1:0] m_axis_tdata,
    output wire [       `LG_STRB_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire [      `LG_TUSER_W-1:0] m_axis_tuser
);

    // Unit interconnect
    wire [     `LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg;
    wire [                `LG_NUM_QUEUES-1:0] q_sq_reset;
    wire [                `LG_NUM_QUEUES-1:0] q_cq_reset;
    wire                                      q_cmd_valid;
    wire [                   `LG_QUEUE_W-1:0] q_cmd_queue;
    wire [                      `LG_QC_W-1:0] q_cmd_op;
    wire [       `LG_NUM_QUEUES*`LG_QS_W-1:0] q_state;
    wire [             `LG_NUM_QUEUES*16-1:0] q_sq_head;
    wire [             `LG_NUM_QUEUES*16-1:0] q_cq_tail;
    wire [              `LG_NUM_QUEUES*8-1:0] q_err_cause;
    wire [                `LG_NUM_QUEUES-1:0] q_quiet;
    wire [                  `LG_NUM_JOBS-1:0] q_job_busy;
    wire [                `LG_NUM_QUEUES-1:0] q_comp_pulse;
    wire                                      q_err_pulse;
    wire                                      adm_valid;
    wire [                   `LG_TABLE_W-1:0] adm_table;
    wire                                      adm_slot;
    wire                                      adm_defined;
    wire [                      `LG_TD_W-1:0] adm_desc;
    wire                                      rel_valid;
    wire [                   `LG_TABLE_W-1:0] rel_table;
    wire                                      rel_slot;
    wire                                      tbl_cmd_valid;
    wire [                      `LG_TC_W-1:0] tbl_cmd_op;
    wire [                   `LG_TABLE_W-1:0] tbl_cmd_table;
    wire [                      `LG_TD_W-1:0] tbl_cmd_desc;
    wire [                     `LG_ROW_W-1:0] tbl_cmd_first;
    wire [                    `LG_ROWS_W-1:0] tbl_cmd_count;
    wire                                      tbl_cmd_done;
    wire [                      `LG_TR_W-1:0] tbl_cmd_result;
    wire [                `LG_NUM_TABLES-1:0] tbl_live;
    wire [              2*`LG_NUM_TABLES-1:0] tbl_defined;
    wire [ 2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt;
    wire [    2*`LG_NUM_TABLES*`LG_GEN_W-1:0] tbl_gens;
    wire                                      tbl_wr_valid;
    wire [                   `LG_TABLE_W-1:0] tbl_wr_table;
    wire                                      tbl_wr_slot;
    wire [                      `LG_TD_W-1:0] tbl_wr_desc;
    wire                                      tbl_flip_valid;
    wire [                   `LG_TABLE_W-1:0] tbl_flip_table;
    wire                                      retire_valid;
    wire [                   `LG_TABLE_W-1:0] retire_table;
    wire                                      abort_req_valid;
    wire [                   `LG_QUEUE_W-1:0] abort_req_queue;
    wire                                      abort_done_valid;
    wire                                      q_abort_pulse;
    wire [                   `LG_QUEUE_W-1:0] abort_done_queue;
    wire                                      abort_valid;
    wire [                `LG_NUM_QUEUES-1:0] abort_mask;
    wire [                `LG_NUM_QUEUES-1:0] abort_active;
    wire [                `LG_NUM_QUEUES-1:0] queue_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] track_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] fetch_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] index_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] assemble_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] reduce_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] output_q_busy;
    wire [                `LG_NUM_QUEUES-1:0] update_q_busy;
    wire                                      inv_valid;
    wire [                   `LG_TABLE_W-1:0] inv_table;
    wire [                               1:0] inv_slot_mask;
    wire                                      cinv_valid;
    wire                                      cinv_ready;
    wire [                   `LG_TABLE_W-1:0] cinv_table;
    wire [                               1:0] cinv_slot_mask;
    wire [                     `LG_ROW_W-1:0] cinv_first;
    wire [                    `LG_ROWS_W-1:0] cinv_count;
    wire                                      cinv_done;
    wire [                `LG_NUM_USLOTS-1:0] haz_valid;
    wire [      `LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key;
    wire                                      haz_take_valid;
    wire [                   `LG_USLOT_W-1:0] haz_take_slot;
    wire [                     `LG_KEY_W-1:0] haz_take_key;
    wire [                `LG_NUM_USLOTS-1:0] haz_write_ok;
    wire                                      haz_release_valid;
    wire [                   `LG_USLOT_W-1:0] haz_release_slot;
    wire                                      jctx_valid;
    wire [                     `LG_JOB_W-1:0] jctx_job;
    wire [                      `LG_JI_W-1:0] jctx_info;
    wire [                  `LG_NUM_JOBS-1:0] job_valid;
    wire [                      `LG_XI_W-1:0] jctx_index;
    wire [                      `LG_XA_W-1:0] jctx_assemble;
    wire [                      `LG_XR_W-1:0] jctx_reduce;
    wire [                      `LG_XO_W-1:0] jctx_output;
    wire [                      `LG_XU_W-1:0] jctx_update;
    wire                                      trk_init_done;
    wire                                      fetch_init_done;
    wire                                      upd_present;
    wire                                      bag_valid;
    wire                                      bag_ready;
    wire [                     `LG_JOB_W-1:0] bag_job;
    wire [                     `LG_BAG_W-1:0] bag_num;
    wire [                `LG_NUM_QUEUES-1:0] q_frame_en;
    wire                                      unstage_valid;
    wire [                   `LG_QUEUE_W-1:0] unstage_queue;
    wire                                      bag_done_valid;
    wire [                     `LG_JOB_W-1:0] bag_done_job;
    wire                                      bag_done_err;
    wire                                      cmp_valid;
    wire                                      cmp_ready;
    wire [                   `LG_QUEUE_W-1:0] cmp_queue;
    wire [                    `LG_ADDR_W-1:0] cmp_addr;
    wire [                      `LG_CR_W-1:0] cmp_data;
    wire                                      cmp_done_valid;
    wire [                   `LG_QUEUE_W-1:0] cmp_done_queue;
    wire [                               1:0] cmp_done_resp;
    wire                                      ujob_valid;
    wire                                      ujob_ready;
    wire [                     `LG_JOB_W-1:0] ujob_job;
    wire                                      ujob_done_valid;
    wire [                     `LG_JOB_W-1:0] ujob_done_job;
    wire [                               7:0] ujob_done_status;
    wire [               `LG_UPD_COUNT_W-1:0] ujob_done_count;
    wire [               `LG_UPD_COUNT_W-1:0] ujob_done_errors;
    wire                                      sq_req_valid;
    wire                                      sq_req_ready;
    wire [                    `LG_ADDR_W-1:0] sq_req_addr;
    wire [                   `LG_BEATS_W-1:0] sq_req_beats;
    wire [                  `LG_SR_TAG_W-1:0] sq_req_tag;
    wire [                   `LG_QUEUE_W-1:0] sq_req_queue;
    wire                                      si_req_valid;
    wire                                      si_req_ready;
    wire [                    `LG_ADDR_W-1:0] si_req_addr;
    wire [                   `LG_BEATS_W-1:0] si_req_beats;
    wire [                  `LG_SR_TAG_W-1:0] si_req_tag;
    wire [                   `LG_QUEUE_W-1:0] si_req_queue;
    wire                                      su_req_valid;
    wire                                      su_req_ready;
    wire [                    `LG_ADDR_W-1:0] su_req_addr;
    wire [                   `LG_BEATS_W-1:0] su_req_beats;
    wire [                  `LG_SR_TAG_W-1:0] su_req_tag;
    wire [                   `LG_QUEUE_W-1:0] su_req_queue;
    wire                                      sr_valid;
    wire [               `LG_SR_CLIENT_W-1:0] sr_client;
    wire [                  `LG_SR_TAG_W-1:0] sr_tag;
    wire [                    `LG_DATA_W-1:0] sr_data;
    wire [                               1:0] sr_resp;
    wire                                      sr_last;
    wire                                      lk_valid;
    wire                                      lk_ready;
    wire [                     `LG_JOB_W-1:0] lk_job;
    wire [                    `LG_LANE_W-1:0] lk_lane;
    wire                                      lk_bank;
    wire [                     `LG_WIN_W-1:0] lk_slot;
    wire [                   `LG_TABLE_W-1:0] lk_table;
    wire                                      lk_gen_slot;
    wire [                     `LG_ROW_W-1:0] lk_row;
    wire [                   `LG_BEATS_W-1:0] lk_beats;
    wire                                      ul_valid;
    wire                                      ul_ready;
    wire [                   `LG_USLOT_W-1:0] ul_slot;
    wire [                     `LG_JOB_W-1:0] ul_job;
    wire [                   `LG_TABLE_W-1:0] ul_table;
    wire                                      ul_gen_slot;
    wire [                     `LG_ROW_W-1:0] ul_row;
    wire [                   `LG_BEATS_W-1:0] ul_beats;
    wire                                      rq_valid;
    wire                                      rq_ready;
    wire [                   `LG_ENTRY_W-1:0] rq_entry;
    wire [                   `LG_TABLE_W-1:0] rq_table;
    wire                                      rq_gen_slot;
    wire [                     `LG_ROW_W-1:0] rq_row;
    wire [                   `LG_CHUNK_W-1:0] rq_chunk;
    wire [                   `LG_BEATS_W-1:0] rq_beats;
    wire                                      rq_fill;
    wire                                      fq_valid;
    wire                                      fq_ready;
    wire [                   `LG_ENTRY_W-1:0] fq_entry;
    wire [                   `LG_TABLE_W-1:0] fq_table;
    wire                                      fq_gen_slot;
    wire [                     `LG_ROW_W-1:0] fq_row;
    wire [                   `LG_CHUNK_W-1:0] fq_chunk;
    wire [                   `LG_BEATS_W-1:0] fq_beats;
    wire                                      fq_drop_valid;
    wire                                      fq_drop_ready;
    wire [                   `LG_ENTRY_W-1:0] fq_drop_entry;
    wire [                   `LG_BEATS_W-1:0] fq_drop_beats;
    wire [               `LG_NUM_ENTRIES-1:0] entry_orphan;
    wire [               `LG_NUM_ENTRIES-1:0] entry_nofill;
    wire                                      l0_valid;
    wire [                   `LG_ENTRY_W-1:0] l0_entry;
    wire [               `LG_LAND_ADDR_W-1:0] l0_addr;
    wire [                    `LG_DATA_W-1:0] l0_data;
    wire [                               1:0] l0_resp;
    wire [                   `LG_BEATS_W-1:0] l0_beats;
    wire                                      l1_valid;
    wire [                   `LG_ENTRY_W-1:0] l1_entry;
    wire [               `LG_LAND_ADDR_W-1:0] l1_addr;
    wire [                    `LG_DATA_W-1:0] l1_data;
    wire [                               1:0] l1_resp;
    wire [                   `LG_BEATS_W-1:0] l1_beats;
    wire                                      lc_valid;
    wire                                      lc_ready;
    wire [                   `LG_ENTRY_W-1:0] lc_entry;
    wire [               `LG_LAND_ADDR_W-1:0] lc_addr;
    wire                                      lc_pair;
    wire [                  2*`LG_DATA_W-1:0] lc_data;
    wire [                               1:0] lc_resp;
    wire [                   `LG_BEATS_W-1:0] lc_beats;
    wire                                      drop_valid;
    wire [                   `LG_ENTRY_W-1:0] drop_entry;
    wire [                   `LG_BEATS_W-1:0] drop_beats;
    wire [                   `LG_BEATS_W-1:0] drop_total;
    wire                                      ld_valid;
    wire [                   `LG_ENTRY_W-1:0] ld_entry;
    wire                                      ld_error;
    wire [                               1:0] ld_resp;
    wire                                      ld_ready;
    wire                                      wk_valid;
    wire                                      wk_ready;
    wire [                  `LG_WAITER_W-1:0] wk_waiter;
    wire [                   `LG_ENTRY_W-1:0] wk_entry;
    wire [                   `LG_CHUNK_W-1:0] wk_chunk;
    wire                                      wk_error;
    wire [                               1:0] wk_resp;
    wire                                      dd_valid;
    wire [                   `LG_ENTRY_W-1:0] dd_entry;
    wire                                      win_valid;
    wire [                    `LG_LANE_W-1:0] win_lane;
    wire [                     `LG_WIN_W-1:0] win_slot;
    wire                                      win_end;
    wire [                              31:0] win_weight;
    wire [                               5:0] win_offset;
    wire [                  `LG_BAGLEN_W-1:0] win_count;
    wire [                      `LG_EC_W-1:0] win_cause;
    wire [                               1:0] win_resp;
    wire [                     `LG_POS_W-1:0] win_pos;
    wire                                      frm_valid;
    wire [                    `LG_LANE_W-1:0] frm_lane;
    wire [                     `LG_JOB_W-1:0] frm_job;
    wire [                     `LG_BAG_W-1:0] frm_bag;
    wire                                      frm_bank;
    wire [                 `LG_NUM_LANES-1:0] win_retire;
    wire [                 `LG_NUM_LANES-1:0] lane_stop;
    wire [               2*`LG_NUM_LANES-1:0] lane_bank_idle;
    wire [                 `LG_NUM_LANES-1:0] convert_lane_busy;
    reg  [               2*`LG_NUM_LANES-1:0] index_bank_idle;
    wire                                      lane_free_valid;
    wire [                    `LG_LANE_W-1:0] lane_free_lane;
    wire                                      dl_valid;
    wire                                      dl_ready;
    wire [                    `LG_LANE_W-1:0] dl_lane;
    wire [                     `LG_JOB_W-1:0] dl_job;
    wire                                      dl_update;
    wire [                   `LG_USLOT_W-1:0] dl_uslot;
    wire [                   `LG_GROUP_W-1:0] dl_group;
    wire                                      dl_half;
    wire [                     `LG_LANES-1:0] dl_mask;
    wire                                      dl_first;
    wire                                      dl_last;
    wire [                     `LG_FMT_W-1:0] dl_fmt;
    wire [              `LG_CHUNK_DATA_W-1:0] dl_data;
    wire [                              31:0] dl_weight;
    wire [                              31:0] dl_scale;
    wire [                              31:0] dl_bias;
    wire                                      dl_end;
    wire [                  `LG_BAGLEN_W-1:0] dl_count;
    wire [                      `LG_EC_W-1:0] dl_cause;
    wire [                               1:0] dl_resp;
    wire [                     `LG_POS_W-1:0] dl_pos;
    wire                                      cv_valid;
    wire [                    `LG_LANE_W-1:0] cv_lane;
    wire [                     `LG_JOB_W-1:0] cv_job;
    wire                                      cv_update;
    wire [                   `LG_USLOT_W-1:0] cv_uslot;
    wire [                   `LG_GROUP_W-1:0] cv_group;
    wire [                     `LG_LANES-1:0] cv_mask;
    wire                                      cv_first;
    wire                                      cv_last;
    wire [               `LG_LANE_DATA_W-1:0] cv_data;
    wire [                              31:0] cv_weight;
    wire                                      cv_end;
    wire [                  `LG_BAGLEN_W-1:0] cv_count;
    wire [                      `LG_EC_W-1:0] cv_cause;
    wire [                               1:0] cv_resp;
    wire [                     `LG_POS_W-1:0] cv_pos;
    wire                                      cv_ready_reduce;
    wire                                      cv_ready_update;
    wire [                `LG_NUM_USLOTS-1:0] uslot_ready;
    wire [`LG_NUM_LANES*`LG_NUM_GROUPS*2-1:0] acc_busy;
    wire [                 `LG_NUM_LANES-1:0] lane_done;
    wire [        `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause;
    wire [               `LG_NUM_LANES*2-1:0] lane_resp;
    wire [       `LG_NUM_LANES*`LG_POS_W-1:0] lane_pos;
    wire                                      ro_req_valid;
    wire                                      ro_req_ready;
    wire [                    `LG_LANE_W-1:0] ro_req_lane;
    wire                                      ro_req_discard;
    wire                                      ro_valid;
    wire                                      ro_ready;
    wire [                    `LG_LANE_W-1:0] ro_lane;
    wire [                   `LG_GROUP_W-1:0] ro_group;
    wire [               `LG_LANE_DATA_W-1:0] ro_data;
    wire [                     `LG_LANES-1:0] ro_mask;
    wire                                      ro_last;
    wire                                      uw_valid;
    wire                                      uw_ready;
    wire [                    `LG_ADDR_W-1:0] uw_addr;
    wire [                   `LG_BEATS_W-1:0] uw_beats;
    wire [                    `LG_DATA_W-1:0] uw_data;
    wire [                    `LG_STRB_W-1:0] uw_strb;
    wire                                      uw_last;
    wire                                      uw_done_valid;
    wire [                               1:0] uw_done_resp;
    wire                                      ue_valid;
    wire                                      ue_ready;
    wire [                     `LG_JOB_W-1:0] ue_job;
    wire [                     `LG_POS_W-1:0] ue_pos;
    wire [                      `LG_EC_W-1:0] ue_cause;
    wire [                               1:0] ue_resp;
    wire                                      ue_done_valid;
    wire [                               1:0] ue_done_resp;
    wire                                      uinv_valid;
    wire                                      uinv_ready;
    wire [                   `LG_TABLE_W-1:0] uinv_table;
    wire                                      uinv_slot;
    wire [                     `LG_ROW_W-1:0] uinv_row;
    wire                                      cv_ready;
    wire [                `LG_NUM_TABLES-1:0] tbl_retiring;
    wire                                      l0_hold;
    wire                                      l1_hold;
    wire                                      m_axi_rd0_arvalid_unit;
    wire                                      m_axi_rd0_rready_unit;
    wire                                      m_axi_rd1_arvalid_unit;
    wire                                      m_axi_rd1_rready_unit;
    wire                                      m_axi_wr_awvalid_unit;
    wire                                      m_axi_wr_bready_unit;
    wire                                      m_axi_wr_wvalid_unit;
    wire                                      m_axis_tvalid_unit;
    wire                                      s_axil_arready_unit;
    wire                                      s_axil_awready_unit;
    wire                                      s_axil_bvalid_unit;
    wire                                      s_axil_rvalid_unit;
    wire                                      s_axil_wready_unit;
    wire                                      irq_unit;

    // Nothing is valid or ready, and irq is low, while in reset
    assign m_axi_rd0_arvalid = m_axi_rd0_arvalid_unit & rst_n;
    assign m_axi_rd0_rready = m_axi_rd0_rready_unit & rst_n;
    assign m_axi_rd1_arvalid = m_axi_rd1_arvalid_unit & rst_n;
    assign m_axi_rd1_rready = m_axi_rd1_rready_unit & rst_n;
    assign m_axi_wr_awvalid = m_axi_wr_awvalid_unit & rst_n;
    assign m_axi_wr_bready = m_axi_wr_bready_unit & rst_n;
    assign m_axi_wr_wvalid = m_axi_wr_wvalid_unit & rst_n;
    assign m_axis_tvalid = m_axis_tvalid_unit & rst_n;
    assign s_axil_arready = s_axil_arready_unit & rst_n;
    assign s_axil_awready = s_axil_awready_unit & rst_n;
    assign s_axil_bvalid = s_axil_bvalid_unit & rst_n;
    assign s_axil_rvalid = s_axil_rvalid_unit & rst_n;
    assign s_axil_wready = s_axil_wready_unit & rst_n;
    assign irq = irq_unit & rst_n;

    assign cv_ready = cv_update ? cv_ready_update : cv_ready_reduce;

    // Job context slices
    assign jctx_index[`LG_XI_IDX_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_IDX_BASE+:`LG_ADDR_W];
    assign jctx_index[`LG_XI_OFF_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_OFF_BASE+:`LG_ADDR_W];
    assign jctx_index[`LG_XI_WGT_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_WGT_BASE+:`LG_ADDR_W];
    assign jctx_index[`LG_XI_PAD+:64] = jctx_info[`LG_JI_PAD+:64];
    assign jctx_index[`LG_XI_NUM_IDX+:32] = jctx_info[`LG_JI_NUM_IDX+:32];
    assign jctx_index[`LG_XI_TBL_ROWS+:`LG_ROWS_W] = jctx_info[`LG_JI_TBL_ROWS+:`LG_ROWS_W];
    assign jctx_index[`LG_XI_TBL_DIM+:`LG_DIM_W] = jctx_info[`LG_JI_TBL_DIM+:`LG_DIM_W];
    assign jctx_index[`LG_XI_TBL_FMT+:`LG_FMT_W] = jctx_info[`LG_JI_TBL_FMT+:`LG_FMT_W];
    assign jctx_index[`LG_XI_BASE_LO+:6] = jctx_info[`LG_JI_TBL_BASE+:6];
    assign jctx_index[`LG_XI_STRIDE_LO+:6] = jctx_info[`LG_JI_TBL_STRIDE+:6];
    assign jctx_index[`LG_XI_TABLE+:`LG_TABLE_W] = jctx_info[`LG_JI_TABLE+:`LG_TABLE_W];
    assign jctx_index[`LG_XI_GEN_SLOT] = jctx_info[`LG_JI_GEN_SLOT];
    assign jctx_index[`LG_XI_IDX64] = jctx_info[`LG_JI_IDX64];
    assign jctx_index[`LG_XI_POOL+:2] = jctx_info[`LG_JI_POOL+:2];
    assign jctx_index[`LG_XI_OOB+:2] = jctx_info[`LG_JI_OOB+:2];

    assign jctx_assemble[`LG_XA_BASE_LO+:6] = jctx_info[`LG_JI_TBL_BASE+:6];
    assign jctx_assemble[`LG_XA_STRIDE_LO+:6] = jctx_info[`LG_JI_TBL_STRIDE+:6];
    assign jctx_assemble[`LG_XA_TBL_DIM+:`LG_DIM_W] = jctx_info[`LG_JI_TBL_DIM+:`LG_DIM_W];
    assign jctx_assemble[`LG_XA_TBL_FMT+:`LG_FMT_W] = jctx_info[`LG_JI_TBL_FMT+:`LG_FMT_W];
    assign jctx_assemble[`LG_XA_RELAXED] = jctx_info[`LG_JI_RELAXED];

    assign jctx_reduce[`LG_XR_POOL+:2] = jctx_info[`LG_JI_POOL+:2];
    assign jctx_reduce[`LG_XR_TBL_DIM+:`LG_DIM_W] = jctx_info[`LG_JI_TBL_DIM+:`LG_DIM_W];

    assign jctx_output[`LG_XO_OUT_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_OUT_BASE+:`LG_ADDR_W];
    assign jctx_output[`LG_XO_ERR_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_ERR_BASE+:`LG_ADDR_W];
    assign jctx_output[`LG_XO_OUT_STRIDE+:32] = jctx_info[`LG_JI_OUT_STRIDE+:32];
    assign jctx_output[`LG_XO_TAG+:32] = jctx_info[`LG_JI_TAG+:32];
    assign jctx_output[`LG_XO_TBL_DIM+:`LG_DIM_W] = jctx_info[`LG_JI_TBL_DIM+:`LG_DIM_W];
    assign jctx_output[`LG_XO_OUT_BF16] = jctx_info[`LG_JI_OUT_BF16];
    assign jctx_output[`LG_XO_OUT_STREAM] = jctx_info[`LG_JI_OUT_STREAM];

    assign jctx_update[`LG_XU_IDX_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_IDX_BASE+:`LG_ADDR_W];
    assign jctx_update[`LG_XU_GRAD_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_WGT_BASE+:`LG_ADDR_W];
    assign jctx_update[`LG_XU_STATE_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_STATE_BASE+:`LG_ADDR_W];
    assign jctx_update[`LG_XU_TBL_BASE+:`LG_ADDR_W] = jctx_info[`LG_JI_TBL_BASE+:`LG_ADDR_W];
    assign jctx_update[`LG_XU_PAD+:64] = jctx_info[`LG_JI_PAD+:64];
    assign jctx_update[`LG_XU_NUM_IDX+:32] = jctx_info[`LG_JI_NUM_IDX+:32];
    assign jctx_update[`LG_XU_LR+:32] = jctx_info[`LG_JI_LR+:32];
    assign jctx_update[`LG_XU_EPS+:32] = jctx_info[`LG_JI_EPS+:32];
    assign jctx_update[`LG_XU_TBL_STRIDE+:32] = jctx_info[`LG_JI_TBL_STRIDE+:32];
    assign jctx_update[`LG_XU_TBL_ROWS+:`LG_ROWS_W] = jctx_info[`LG_JI_TBL_ROWS+:`LG_ROWS_W];
    assign jctx_update[`LG_XU_TBL_DIM+:`LG_DIM_W] = jctx_info[`LG_JI_TBL_DIM+:`LG_DIM_W];
    assign jctx_update[`LG_XU_TBL_FMT+:`LG_FMT_W] = jctx_info[`LG_JI_TBL_FMT+:`LG_FMT_W];
    assign jctx_update[`LG_XU_TABLE+:`LG_TABLE_W] = jctx_info[`LG_JI_TABLE+:`LG_TABLE_W];
    assign jctx_update[`LG_XU_GEN_SLOT] = jctx_info[`LG_JI_GEN_SLOT];
    assign jctx_update[`LG_XU_IDX64] = jctx_info[`LG_JI_IDX64];
    assign jctx_update[`LG_XU_OOB+:2] = jctx_info[`LG_JI_OOB+:2];
    assign jctx_update[`LG_XU_OPT] = jctx_info[`LG_JI_OPT];

    lg_regs u_regs (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_axil_awvalid  (s_axil_awvalid),
        .s_axil_awready  (s_axil_awready_unit),
        .s_axil_awaddr   (s_axil_awaddr),
        .s_axil_awprot   (s_axil_awprot),
        .s_axil_wvalid   (s_axil_wvalid),
        .s_axil_wready   (s_axil_wready_unit),
        .s_axil_wdata    (s_axil_wdata),
        .s_axil_wstrb    (s_axil_wstrb),
        .s_axil_bvalid   (s_axil_bvalid_unit),
        .s_axil_bready   (s_axil_bready),
        .s_axil_bresp    (s_axil_bresp),
        .s_axil_arvalid  (s_axil_arvalid),
        .s_axil_arready  (s_axil_arready_unit),
        .s_axil_araddr   (s_axil_araddr),
        .s_axil_arprot   (s_axil_arprot),
        .s_axil_rvalid   (s_axil_rvalid_unit),
        .s_axil_rready   (s_axil_rready),
        .s_axil_rdata    (s_axil_rdata),
        .s_axil_rresp    (s_axil_rresp),
        .irq             (irq_unit),
        .q_cfg           (q_cfg),
        .q_sq_reset      (q_sq_reset),
        .q_cq_reset      (q_cq_reset),
        .q_cmd_valid     (q_cmd_valid),
        .q_cmd_queue     (q_cmd_queue),
        .q_cmd_op        (q_cmd_op),
        .q_state         (q_state),
        .q_sq_head       (q_sq_head),
        .q_cq_tail       (q_cq_tail),
        .q_err_cause     (q_err_cause),
        .q_quiet         (q_quiet),
        .q_job_busy      (q_job_busy),
        .q_comp_pulse    (q_comp_pulse),
        .q_err_pulse     (q_err_pulse),
        .adm_valid       (adm_valid),
        .adm_table       (adm_table),
        .adm_slot        (adm_slot),
        .adm_defined     (adm_defined),
        .adm_desc        (adm_desc),
        .rel_valid       (rel_valid),
        .rel_table       (rel_table),
        .rel_slot        (rel_slot),
        .tbl_cmd_valid   (tbl_cmd_valid),
        .tbl_cmd_op      (tbl_cmd_op),
        .tbl_cmd_table   (tbl_cmd_table),
        .tbl_cmd_desc    (tbl_cmd_desc),
        .tbl_cmd_first   (tbl_cmd_first),
        .tbl_cmd_count   (tbl_cmd_count),
        .tbl_cmd_done    (tbl_cmd_done),
        .tbl_cmd_result  (tbl_cmd_result),
        .tbl_live        (tbl_live),
        .tbl_defined     (tbl_defined),
        .tbl_refcnt      (tbl_refcnt),
        .tbl_gens        (tbl_gens),
        .tbl_wr_valid    (tbl_wr_valid),
        .tbl_wr_table    (tbl_wr_table),
        .tbl_wr_slot     (tbl_wr_slot),
        .tbl_wr_desc     (tbl_wr_desc),
        .tbl_flip_valid  (tbl_flip_valid),
        .tbl_flip_table  (tbl_flip_table),
        .retire_valid    (retire_valid),
        .retire_table    (retire_table),
        .trk_init_done   (trk_init_done),
        .fetch_init_done (fetch_init_done),
        .tbl_retiring    (tbl_retiring),
        .abort_done_valid(q_abort_pulse),
        .upd_present     (upd_present)
    );

    lg_reconf u_reconf (
        .clk              (clk),
        .rst_n            (rst_n),
        .tbl_cmd_valid    (tbl_cmd_valid),
        .tbl_cmd_op       (tbl_cmd_op),
        .tbl_cmd_table    (tbl_cmd_table),
        .tbl_cmd_desc     (tbl_cmd_desc),
        .tbl_cmd_first    (tbl_cmd_first),
        .tbl_cmd_count    (tbl_cmd_count),
        .tbl_cmd_done     (tbl_cmd_done),
        .tbl_cmd_result   (tbl_cmd_result),
        .tbl_live         (tbl_live),
        .tbl_defined      (tbl_defined),
        .tbl_refcnt       (tbl_refcnt),
        .tbl_gens         (tbl_gens),
        .tbl_wr_valid     (tbl_wr_valid),
        .tbl_wr_table     (tbl_wr_table),
        .tbl_wr_slot      (tbl_wr_slot),
        .tbl_wr_desc      (tbl_wr_desc),
        .tbl_flip_valid   (tbl_flip_valid),
        .tbl_flip_table   (tbl_flip_table),
        .retire_valid     (retire_valid),
        .retire_table     (retire_table),
        .abort_req_valid  (abort_req_valid),
        .abort_req_queue  (abort_req_queue),
        .abort_done_valid (abort_done_valid),
        .abort_done_queue (abort_done_queue),
        .abort_valid      (abort_valid),
        .abort_mask       (abort_mask),
        .abort_active     (abort_active),
        .queue_q_busy     (queue_q_busy),
        .track_q_busy     (track_q_busy),
        .fetch_q_busy     (fetch_q_busy),
        .index_q_busy     (index_q_busy),
        .assemble_q_busy  (assemble_q_busy),
        .reduce_q_busy    (reduce_q_busy),
        .output_q_busy    (output_q_busy),
        .update_q_busy    (update_q_busy),
        .inv_valid        (inv_valid),
        .inv_table        (inv_table),
        .inv_slot_mask    (inv_slot_mask),
        .cinv_valid       (cinv_valid),
        .cinv_ready       (cinv_ready),
        .cinv_table       (cinv_table),
        .cinv_slot_mask   (cinv_slot_mask),
        .cinv_first       (cinv_first),
        .cinv_count       (cinv_count),
        .cinv_done        (cinv_done),
        .haz_valid        (haz_valid),
        .haz_key          (haz_key),
        .haz_take_valid   (haz_take_valid),
        .haz_take_slot    (haz_take_slot),
        .haz_take_key     (haz_take_key),
        .haz_write_ok     (haz_write_ok),
        .haz_release_valid(haz_release_valid),
        .haz_release_slot (haz_release_slot),
        .tbl_retiring     (tbl_retiring)
    );

    lg_queue u_queue (
        .clk             (clk),
        .rst_n           (rst_n),
        .q_cfg           (q_cfg),
        .q_sq_reset      (q_sq_reset),
        .q_cq_reset      (q_cq_reset),
        .q_cmd_valid     (q_cmd_valid),
        .q_cmd_queue     (q_cmd_queue),
        .q_cmd_op        (q_cmd_op),
        .q_state         (q_state),
        .q_sq_head       (q_sq_head),
        .q_cq_tail       (q_cq_tail),
        .q_err_cause     (q_err_cause),
        .q_quiet         (q_quiet),
        .q_job_busy      (q_job_busy),
        .q_comp_pulse    (q_comp_pulse),
        .q_err_pulse     (q_err_pulse),
        .q_abort_pulse   (q_abort_pulse),
        .adm_valid       (adm_valid),
        .adm_table       (adm_table),
        .adm_slot        (adm_slot),
        .adm_defined     (adm_defined),
        .adm_desc        (adm_desc),
        .rel_valid       (rel_valid),
        .rel_table       (rel_table),
        .rel_slot        (rel_slot),
        .abort_req_valid (abort_req_valid),
        .abort_req_queue (abort_req_queue),
        .abort_done_valid(abort_done_valid),
        .abort_done_queue(abort_done_queue),
        .queue_q_busy    (queue_q_busy),
        .jctx_valid      (jctx_valid),
        .jctx_job        (jctx_job),
        .jctx_info       (jctx_info),
        .job_valid       (job_valid),
        .trk_init_done   (trk_init_done),
        .fetch_init_done (fetch_init_done),
        .upd_present     (upd_present),
        .bag_valid       (bag_valid),
        .bag_ready       (bag_ready),
        .bag_job         (bag_job),
        .bag_num         (bag_num),
        .q_frame_en      (q_frame_en),
        .unstage_valid   (unstage_valid),
        .unstage_queue   (unstage_queue),
        .bag_done_valid  (bag_done_valid),
        .bag_done_job    (bag_done_job),
        .bag_done_err    (bag_done_err),
        .cmp_valid       (cmp_valid),
        .cmp_ready       (cmp_ready),
        .cmp_queue       (cmp_queue),
        .cmp_addr        (cmp_addr),
        .cmp_data        (cmp_data),
        .cmp_done_valid  (cmp_done_valid),
        .cmp_done_queue  (cmp_done_queue),
        .cmp_done_resp   (cmp_done_resp),
        .ujob_valid      (ujob_valid),
        .ujob_ready      (ujob_ready),
        .ujob_job        (ujob_job),
        .ujob_done_valid (ujob_done_valid),
        .ujob_done_job   (ujob_done_job),
        .ujob_done_status(ujob_done_status),
        .ujob_done_count (ujob_done_count),
        .ujob_done_errors(ujob_done_errors),
        .sq_req_valid    (sq_req_valid),
        .sq_req_ready    (sq_req_ready),
        .sq_req_addr     (sq_req_addr),
        .sq_req_beats    (sq_req_beats),
        .sq_req_tag      (sq_req_tag),
        .sq_req_queue    (sq_req_queue),
        .sr_valid        (sr_valid),
        .sr_client       (sr_client),
        .sr_tag          (sr_tag),
        .sr_data         (sr_data),
        .sr_resp         (sr_resp),
        .sr_last         (sr_last),
        .frm_valid       (frm_valid),
        .frm_job         (frm_job)
    );

    // Lane release waits for lg_convert as well as lg_assemble
    always @(*) begin : p_index_bank_idle
        integer l;

        for (l = 0; l < `LG_NUM_LANES; l = l + 1) begin
            index_bank_idle[2*l+:2] = lane_bank_idle[2*l+:2] & {2{!convert_lane_busy[l]}};
        end
    end

    lg_index u_index (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .index_q_busy   (index_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_index),
        .job_valid      (job_valid),
        .bag_valid      (bag_valid),
        .bag_ready      (bag_ready),
        .bag_job        (bag_job),
        .bag_num        (bag_num),
        .q_frame_en     (q_frame_en),
        .unstage_valid  (unstage_valid),
        .unstage_queue  (unstage_queue),
        .si_req_valid   (si_req_valid),
        .si_req_ready   (si_req_ready),
        .si_req_addr    (si_req_addr),
        .si_req_beats   (si_req_beats),
        .si_req_tag     (si_req_tag),
        .si_req_queue   (si_req_queue),
        .sr_valid       (sr_valid),
        .sr_client      (sr_client),
        .sr_tag         (sr_tag),
        .sr_data        (sr_data),
        .sr_resp        (sr_resp),
        .sr_last        (sr_last),
        .lk_valid       (lk_valid),
        .lk_ready       (lk_ready),
        .lk_job         (lk_job),
        .lk_lane        (lk_lane),
        .lk_bank        (lk_bank),
        .lk_slot        (lk_slot),
        .lk_table       (lk_table),
        .lk_gen_slot    (lk_gen_slot),
        .lk_row         (lk_row),
        .lk_beats       (lk_beats),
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
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bag        (frm_bag),
        .frm_bank       (frm_bank),
        .win_retire     (win_retire),
        .lane_stop      (lane_stop),
        .lane_bank_idle (index_bank_idle),
        .lane_free_valid(lane_free_valid),
        .lane_free_lane (lane_free_lane)
    );

    lg_track u_track (
        .clk              (clk),
        .rst_n            (rst_n),
        .abort_valid      (abort_valid),
        .abort_mask       (abort_mask),
        .abort_active     (abort_active),
        .track_q_busy     (track_q_busy),
        .inv_valid        (inv_valid),
        .inv_table        (inv_table),
        .inv_slot_mask    (inv_slot_mask),
        .haz_valid        (haz_valid),
        .haz_key          (haz_key),
        .haz_take_valid   (haz_take_valid),
        .haz_take_slot    (haz_take_slot),
        .haz_take_key     (haz_take_key),
        .haz_write_ok     (haz_write_ok),
        .haz_release_valid(haz_release_valid),
        .haz_release_slot (haz_release_slot),
        .jctx_valid       (jctx_valid),
        .jctx_job         (jctx_job),
        .jctx_cache       (jctx_info[`LG_JI_TBL_CACHE]),
        .job_valid        (job_valid),
        .trk_init_done    (trk_init_done),
        .lk_valid         (lk_valid),
        .lk_ready         (lk_ready),
        .lk_job           (lk_job),
        .lk_lane          (lk_lane),
        .lk_bank          (lk_bank),
        .lk_slot          (lk_slot),
        .lk_table         (lk_table),
        .lk_gen_slot      (lk_gen_slot),
        .lk_row           (lk_row),
        .lk_beats         (lk_beats),
        .ul_valid         (ul_valid),
        .ul_ready         (ul_ready),
        .ul_slot          (ul_slot),
        .ul_job           (ul_job),
        .ul_table         (ul_table),
        .ul_gen_slot      (ul_gen_slot),
        .ul_row           (ul_row),
        .ul_beats         (ul_beats),
        .rq_valid         (rq_valid),
        .rq_ready         (rq_ready),
        .rq_entry         (rq_entry),
        .rq_table         (rq_table),
        .rq_gen_slot      (rq_gen_slot),
        .rq_row           (rq_row),
        .rq_chunk         (rq_chunk),
        .rq_beats         (rq_beats),
        .rq_fill          (rq_fill),
        .entry_orphan     (entry_orphan),
        .entry_nofill     (entry_nofill),
        .ld_valid         (ld_valid),
        .ld_entry         (ld_entry),
        .ld_error         (ld_error),
        .ld_resp          (ld_resp),
        .ld_ready         (ld_ready),
        .wk_valid         (wk_valid),
        .wk_ready         (wk_ready),
        .wk_waiter        (wk_waiter),
        .wk_entry         (wk_entry),
        .wk_chunk         (wk_chunk),
        .wk_error         (wk_error),
        .wk_resp          (wk_resp),
        .dd_valid         (dd_valid),
        .dd_entry         (dd_entry)
    );

    lg_fetch u_fetch (
        .clk              (clk),
        .rst_n            (rst_n),
        .m_axi_rd0_arvalid(m_axi_rd0_arvalid_unit),
        .m_axi_rd0_arready(m_axi_rd0_arready),
        .m_axi_rd0_arid   (m_axi_rd0_arid),
        .m_axi_rd0_araddr (m_axi_rd0_araddr),
        .m_axi_rd0_arlen  (m_axi_rd0_arlen),
        .m_axi_rd0_arsize (m_axi_rd0_arsize),
        .m_axi_rd0_arburst(m_axi_rd0_arburst),
        .m_axi_rd0_arcache(m_axi_rd0_arcache),
        .m_axi_rd0_arprot (m_axi_rd0_arprot),
        .m_axi_rd0_rvalid (m_axi_rd0_rvalid),
        .m_axi_rd0_rready (m_axi_rd0_rready_unit),
        .m_axi_rd0_rid    (m_axi_rd0_rid),
        .m_axi_rd0_rdata  (m_axi_rd0_rdata),
        .m_axi_rd0_rresp  (m_axi_rd0_rresp),
        .m_axi_rd0_rlast  (m_axi_rd0_rlast),
        .m_axi_rd1_arvalid(m_axi_rd1_arvalid_unit),
        .m_axi_rd1_arready(m_axi_rd1_arready),
        .m_axi_rd1_arid   (m_axi_rd1_arid),
        .m_axi_rd1_araddr (m_axi_rd1_araddr),
        .m_axi_rd1_arlen  (m_axi_rd1_arlen),
        .m_axi_rd1_arsize (m_axi_rd1_arsize),
        .m_axi_rd1_arburst(m_axi_rd1_arburst),
        .m_axi_rd1_arcache(m_axi_rd1_arcache),
        .m_axi_rd1_arprot (m_axi_rd1_arprot),
        .m_axi_rd1_rvalid (m_axi_rd1_rvalid),
        .m_axi_rd1_rready (m_axi_rd1_rready_unit),
        .m_axi_rd1_rid    (m_axi_rd1_rid),
        .m_axi_rd1_rdata  (m_axi_rd1_rdata),
        .m_axi_rd1_rresp  (m_axi_rd1_rresp),
        .m_axi_rd1_rlast  (m_axi_rd1_rlast),
        .abort_valid      (abort_valid),
        .abort_mask       (abort_mask),
        .abort_active     (abort_active),
        .fetch_q_busy     (fetch_q_busy),
        .geo_wr_valid     (tbl_wr_valid),
        .geo_wr_table     (tbl_wr_table),
        .geo_wr_slot      (tbl_wr_slot),
        .geo_wr_base      (tbl_wr_desc[`LG_TD_BASE+:`LG_ADDR_W]),
        .geo_wr_stride    (tbl_wr_desc[`LG_TD_STRIDE+:32]),
        .fetch_init_done  (fetch_init_done),
        .sq_req_valid     (sq_req_valid),
        .sq_req_ready     (sq_req_ready),
        .sq_req_addr      (sq_req_addr),
        .sq_req_beats     (sq_req_beats),
        .sq_req_tag       (sq_req_tag),
        .sq_req_queue     (sq_req_queue),
        .si_req_valid     (si_req_valid),
        .si_req_ready     (si_req_ready),
        .si_req_addr      (si_req_addr),
        .si_req_beats     (si_req_beats),
        .si_req_tag       (si_req_tag),
        .si_req_queue     (si_req_queue),
        .su_req_valid     (su_req_valid),
        .su_req_ready     (su_req_ready),
        .su_req_addr      (su_req_addr),
        .su_req_beats     (su_req_beats),
        .su_req_tag       (su_req_tag),
        .su_req_queue     (su_req_queue),
        .sr_valid         (sr_valid),
        .sr_client        (sr_client),
        .sr_tag           (sr_tag),
        .sr_data          (sr_data),
        .sr_resp          (sr_resp),
        .sr_last          (sr_last),
        .fq_valid         (fq_valid),
        .fq_ready         (fq_ready),
        .fq_entry         (fq_entry),
        .fq_table         (fq_table),
        .fq_gen_slot      (fq_gen_slot),
        .fq_row           (fq_row),
        .fq_chunk         (fq_chunk),
        .fq_beats         (fq_beats),
        .fq_drop_valid    (fq_drop_valid),
        .fq_drop_ready    (fq_drop_ready),
        .fq_drop_entry    (fq_drop_entry),
        .fq_drop_beats    (fq_drop_beats),
        .entry_orphan     (entry_orphan),
        .entry_nofill     (entry_nofill),
        .l0_valid         (l0_valid),
        .l0_entry         (l0_entry),
        .l0_addr          (l0_addr),
        .l0_data          (l0_data),
        .l0_resp          (l0_resp),
        .l0_beats         (l0_beats),
        .l1_valid         (l1_valid),
        .l1_entry         (l1_entry),
        .l1_addr          (l1_addr),
        .l1_data          (l1_data),
        .l1_resp          (l1_resp),
        .l1_beats         (l1_beats),
        .l0_hold          (l0_hold),
        .l1_hold          (l1_hold),
        .drop_valid       (drop_valid),
        .drop_entry       (drop_entry),
        .drop_beats       (drop_beats),
        .drop_total       (drop_total)
    );

    lg_assemble u_assemble (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .assemble_q_busy(assemble_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_assemble),
        .job_valid      (job_valid),
        .entry_orphan   (entry_orphan),
        .entry_nofill   (entry_nofill),
        .l0_valid       (l0_valid),
        .l0_entry       (l0_entry),
        .l0_addr        (l0_addr),
        .l0_data        (l0_data),
        .l0_resp        (l0_resp),
        .l0_beats       (l0_beats),
        .l1_valid       (l1_valid),
        .l1_entry       (l1_entry),
        .l1_addr        (l1_addr),
        .l1_data        (l1_data),
        .l1_resp        (l1_resp),
        .l1_beats       (l1_beats),
        .lc_valid       (lc_valid),
        .lc_ready       (lc_ready),
        .lc_entry       (lc_entry),
        .lc_addr        (lc_addr),
        .lc_pair        (lc_pair),
        .lc_data        (lc_data),
        .lc_resp        (lc_resp),
        .lc_beats       (lc_beats),
        .drop_valid     (drop_valid),
        .drop_entry     (drop_entry),
        .drop_beats     (drop_beats),
        .drop_total     (drop_total),
        .ld_valid       (ld_valid),
        .ld_entry       (ld_entry),
        .ld_error       (ld_error),
        .ld_resp        (ld_resp),
        .ld_ready       (ld_ready),
        .ul_valid       (ul_valid),
        .ul_ready       (ul_ready),
        .ul_slot        (ul_slot),
        .ul_job         (ul_job),
        .ul_row         (ul_row),
        .wk_valid       (wk_valid),
        .wk_ready       (wk_ready),
        .wk_waiter      (wk_waiter),
        .wk_entry       (wk_entry),
        .wk_chunk       (wk_chunk),
        .wk_error       (wk_error),
        .wk_resp        (wk_resp),
        .dd_valid       (dd_valid),
        .dd_entry       (dd_entry),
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
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bag        (frm_bag),
        .frm_bank       (frm_bank),
        .win_retire     (win_retire),
        .lane_stop      (lane_stop),
        .lane_bank_idle (lane_bank_idle),
        .dl_valid       (dl_valid),
        .dl_ready       (dl_ready),
        .dl_lane        (dl_lane),
        .dl_job         (dl_job),
        .dl_update      (dl_update),
        .dl_uslot       (dl_uslot),
        .dl_group       (dl_group),
        .dl_half        (dl_half),
        .dl_mask        (dl_mask),
        .dl_first       (dl_first),
        .dl_last        (dl_last),
        .dl_fmt         (dl_fmt),
        .dl_data        (dl_data),
        .dl_weight      (dl_weight),
        .dl_scale       (dl_scale),
        .dl_bias        (dl_bias),
        .dl_end         (dl_end),
        .dl_count       (dl_count),
        .dl_cause       (dl_cause),
        .dl_resp        (dl_resp),
        .dl_pos         (dl_pos),
        .acc_busy       (acc_busy),
        .uslot_ready    (uslot_ready),
        .l0_hold        (l0_hold),
        .l1_hold        (l1_hold)
    );

    lg_convert u_convert (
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
        .lane_busy(convert_lane_busy)
    );

    lg_reduce u_reduce (
        .clk            (clk),
        .rst_n          (rst_n),
        .abort_valid    (abort_valid),
        .abort_mask     (abort_mask),
        .reduce_q_busy  (reduce_q_busy),
        .jctx_valid     (jctx_valid),
        .jctx_job       (jctx_job),
        .jctx_info      (jctx_reduce),
        .job_valid      (job_valid),
        .frm_valid      (frm_valid),
        .frm_lane       (frm_lane),
        .frm_job        (frm_job),
        .frm_bag        (frm_bag),
        .cv_valid       (cv_valid),
        .cv_lane        (cv_lane),
        .cv_job         (cv_job),
        .cv_update      (cv_update),
        .cv_uslot       (cv_uslot),
        .cv_group       (cv_group),
        .cv_mask        (cv_mask),
        .cv_first       (cv_first),
        .cv_last        (cv_last),
        .cv_data        (cv_data),
        .cv_weight      (cv_weight),
        .cv_end         (cv_end),
        .cv_count       (cv_count),
        .cv_cause       (cv_cause),
        .cv_resp        (cv_resp),
        .cv_pos         (cv_pos),
        .cv_ready_reduce(cv_ready_reduce),
        .acc_busy       (acc_busy),
        .lane_done      (lane_done),
        .lane_cause     (lane_cause),
        .lane_resp      (lane_resp),
        .lane_pos       (lane_pos),
        .ro_req_valid   (ro_req_valid),
        .ro_req_ready   (ro_req_ready),
        .ro_req_lane    (ro_req_lane),
        .ro_req_discard (ro_req_discard),
        .ro_valid       (ro_valid),
        .ro_ready       (ro_ready),
        .ro_lane        (ro_lane),
        .ro_group       (ro_group),
        .ro_data        (ro_data),
        .ro_mask        (ro_mask),
        .ro_last        (ro_last)
    );

    lg_output u_output (
        .clk             (clk),
        .rst_n           (rst_n),
        .m_axi_wr_awvalid(m_axi_wr_awvalid_unit),
        .m_axi_wr_awready(m_axi_wr_awready),
        .m_axi_wr_awid   (m_axi_wr_awid),
        .m_axi_wr_awaddr (m_axi_wr_awaddr),
        .m_axi_wr_awlen  (m_axi_wr_awlen),
        .m_axi_wr_awsize (m_axi_wr_awsize),
        .m_axi_wr_awburst(m_axi_wr_awburst),
        .m_axi_wr_awcache(m_axi_wr_awcache),
        .m_axi_wr_awprot (m_axi_wr_awprot),
        .m_axi_wr_wvalid (m_axi_wr_wvalid_unit),
        .m_axi_wr_wready (m_axi_wr_wready),
        .m_axi_wr_wdata  (m_axi_wr_wdata),
        .m_axi_wr_wstrb  (m_axi_wr_wstrb),
        .m_axi_wr_wlast  (m_axi_wr_wlast),
        .m_axi_wr_bvalid (m_axi_wr_bvalid),
        .m_axi_wr_bready (m_axi_wr_bready_unit),
        .m_axi_wr_bid    (m_axi_wr_bid),
        .m_axi_wr_bresp  (m_axi_wr_bresp),
        .m_axis_tvalid   (m_axis_tvalid_unit),
        .m_axis_tready   (m_axis_tready),
        .m_axis_tdata    (m_axis_tdata),
        .m_axis_tkeep    (m_axis_tkeep),
        .m_axis_tlast    (m_axis_tlast),
        .m_axis_tuser    (m_axis_tuser),
        .abort_valid     (abort_valid),
        .abort_mask      (abort_mask),
        .output_q_busy   (output_q_busy),
        .jctx_valid      (jctx_valid),
        .jctx_job        (jctx_job),
        .jctx_info       (jctx_output),
        .job_valid       (job_valid),
        .bag_done_valid  (bag_done_valid),
        .bag_done_job    (bag_done_job),
        .bag_done_err    (bag_done_err),
        .cmp_valid       (cmp_valid),
        .cmp_ready       (cmp_ready),
        .cmp_queue       (cmp_queue),
        .cmp_addr        (cmp_addr),
        .cmp_data        (cmp_data),
        .cmp_done_valid  (cmp_done_valid),
        .cmp_done_queue  (cmp_done_queue),
        .cmp_done_resp   (cmp_done_resp),
        .frm_valid       (frm_valid),
        .frm_lane        (frm_lane),
        .frm_job         (frm_job),
        .frm_bag         (frm_bag),
        .lane_free_valid (lane_free_valid),
        .lane_free_lane  (lane_free_lane),
        .lane_done       (lane_done),
        .lane_cause      (lane_cause),
        .lane_resp       (lane_resp),
        .lane_pos        (lane_pos),
        .ro_req_valid    (ro_req_valid),
        .ro_req_ready    (ro_req_ready),
        .ro_req_lane     (ro_req_lane),
        .ro_req_discard  (ro_req_discard),
        .ro_valid        (ro_valid),
        .ro_ready        (ro_ready),
        .ro_lane         (ro_lane),
        .ro_group        (ro_group),
        .ro_data         (ro_data),
        .ro_mask         (ro_mask),
        .ro_last         (ro_last),
        .uw_valid        (uw_valid),
        .uw_ready        (uw_ready),
        .uw_addr         (uw_addr),
        .uw_beats        (uw_beats),
        .uw_data         (uw_data),
        .uw_strb         (uw_strb),
        .uw_last         (uw_last),
        .uw_done_valid   (uw_done_valid),
        .uw_done_resp    (uw_done_resp),
        .ue_valid        (ue_valid),
        .ue_ready        (ue_ready),
        .ue_job          (ue_job),
        .ue_pos          (ue_pos),
        .ue_cause        (ue_cause),
        .ue_resp         (ue_resp),
        .ue_done_valid   (ue_done_valid),
        .ue_done_resp    (ue_done_resp)
    );

    generate
        if (`LG_HAS_CACHE) begin : g_cache
            lg_cache u_cache (
                .clk           (clk),
                .rst_n         (rst_n),
                .cinv_valid    (cinv_valid),
                .cinv_ready    (cinv_ready),
                .cinv_table    (cinv_table),
                .cinv_slot_mask(cinv_slot_mask),
                .cinv_first    (cinv_first),
                .cinv_count    (cinv_count),
                .cinv_done     (cinv_done),
                .rq_valid      (rq_valid),
                .rq_ready      (rq_ready),
                .rq_entry      (rq_entry),
                .rq_table      (rq_table),
                .rq_gen_slot   (rq_gen_slot),
                .rq_row        (rq_row),
                .rq_chunk      (rq_chunk),
                .rq_beats      (rq_beats),
                .rq_fill       (rq_fill),
                .fq_valid      (fq_valid),
                .fq_ready      (fq_ready),
                .fq_entry      (fq_entry),
                .fq_table      (fq_table),
                .fq_gen_slot   (fq_gen_slot),
                .fq_row        (fq_row),
                .fq_chunk      (fq_chunk),
                .fq_beats      (fq_beats),
                .fq_drop_valid (fq_drop_valid),
                .fq_drop_ready (fq_drop_ready),
                .fq_drop_entry (fq_drop_entry),
                .fq_drop_beats (fq_drop_beats),
                .entry_orphan  (entry_orphan),
                .entry_nofill  (entry_nofill),
                .l0_valid      (l0_valid),
                .l0_entry      (l0_entry),
                .l0_addr       (l0_addr),
                .l0_data       (l0_data),
                .l0_resp       (l0_resp),
                .l0_beats      (l0_beats),
                .l1_valid      (l1_valid),
                .l1_entry      (l1_entry),
                .l1_addr       (l1_addr),
                .l1_data       (l1_data),
                .l1_resp       (l1_resp),
                .l1_beats      (l1_beats),
                .lc_valid      (lc_valid),
                .lc_ready      (lc_ready),
                .lc_entry      (lc_entry),
                .lc_addr       (lc_addr),
                .lc_pair       (lc_pair),
                .lc_data       (lc_data),
                .lc_resp       (lc_resp),
                .lc_beats      (lc_beats),
                .ld_valid      (ld_valid),
                .ld_entry      (ld_entry),
                .ld_error      (ld_error),
                .ld_resp       (ld_resp),
                .uinv_valid    (uinv_valid),
                .uinv_ready    (uinv_ready),
                .uinv_table    (uinv_table),
                .uinv_slot     (uinv_slot),
                .uinv_row      (uinv_row)
            );

        end else begin : g_no_cache
            // Lookups go straight to the fetch unit
            assign fq_valid      = rq_valid;
            assign rq_ready      = fq_ready;
            assign fq_entry      = rq_entry;
            assign fq_table      = rq_table;
            assign fq_gen_slot   = rq_gen_slot;
            assign fq_row        = rq_row;
            assign fq_chunk      = rq_chunk;
            assign fq_beats      = rq_beats;
            assign fq_drop_valid = 1'b0;
            assign fq_drop_entry = {`LG_ENTRY_W{1'b0}};
            assign fq_drop_beats = {`LG_BEATS_W{1'b0}};
            /* verilator lint_off UNUSEDSIGNAL */
            // Nothing waits ahead of lg_fetch to be dropped
            wire unused_drop = fq_drop_ready;
            /* verilator lint_on UNUSEDSIGNAL */
            assign lc_valid   = 1'b0;
            assign lc_entry   = {`LG_ENTRY_W{1'b0}};
            assign lc_addr    = {`LG_LAND_ADDR_W{1'b0}};
            assign lc_pair    = 1'b0;
            assign lc_data    = {2 * `LG_DATA_W{1'b0}};
            assign lc_resp    = 2'b00;
            assign lc_beats   = {`LG_BEATS_W{1'b0}};
            assign cinv_ready = 1'b1;
            assign cinv_done  = cinv_valid;
            assign uinv_ready = 1'b1;
        end

        if (`LG_HAS_UPDATE) begin : g_update
            lg_update u_update (
                .clk              (clk),
                .rst_n            (rst_n),
                .abort_valid      (abort_valid),
                .abort_mask       (abort_mask),
                .abort_active     (abort_active),
                .update_q_busy    (update_q_busy),
                .haz_valid        (haz_valid),
                .haz_key          (haz_key),
                .haz_take_valid   (haz_take_valid),
                .haz_take_slot    (haz_take_slot),
                .haz_take_key     (haz_take_key),
                .haz_write_ok     (haz_write_ok),
                .haz_release_valid(haz_release_valid),
                .haz_release_slot (haz_release_slot),
                .jctx_valid       (jctx_valid),
                .jctx_job         (jctx_job),
                .jctx_info        (jctx_update),
                .job_valid        (job_valid),
                .upd_present      (upd_present),
                .ujob_valid       (ujob_valid),
                .ujob_ready       (ujob_ready),
                .ujob_job         (ujob_job),
                .ujob_done_valid  (ujob_done_valid),
                .ujob_done_job    (ujob_done_job),
                .ujob_done_status (ujob_done_status),
                .ujob_done_count  (ujob_done_count),
                .ujob_done_errors (ujob_done_errors),
                .su_req_valid     (su_req_valid),
                .su_req_ready     (su_req_ready),
                .su_req_addr      (su_req_addr),
                .su_req_beats     (su_req_beats),
                .su_req_tag       (su_req_tag),
                .su_req_queue     (su_req_queue),
                .sr_valid         (sr_valid),
                .sr_client        (sr_client),
                .sr_tag           (sr_tag),
                .sr_data          (sr_data),
                .sr_resp          (sr_resp),
                .sr_last          (sr_last),
                .ul_valid         (ul_valid),
                .ul_ready         (ul_ready),
                .ul_slot          (ul_slot),
                .ul_job           (ul_job),
                .ul_table         (ul_table),
                .ul_gen_slot      (ul_gen_slot),
                .ul_row           (ul_row),
                .ul_beats         (ul_beats),
                .cv_valid         (cv_valid),
                .cv_lane          (cv_lane),
                .cv_job           (cv_job),
                .cv_update        (cv_update),
                .cv_uslot         (cv_uslot),
                .cv_group         (cv_group),
                .cv_mask          (cv_mask),
                .cv_first         (cv_first),
                .cv_last          (cv_last),
                .cv_data          (cv_data),
                .cv_weight        (cv_weight),
                .cv_end           (cv_end),
                .cv_count         (cv_count),
                .cv_cause         (cv_cause),
                .cv_resp          (cv_resp),
                .cv_pos           (cv_pos),
                .cv_ready_update  (cv_ready_update),
                .uslot_ready      (uslot_ready),
                .uw_valid         (uw_valid),
                .uw_ready         (uw_ready),
                .uw_addr          (uw_addr),
                .uw_beats         (uw_beats),
                .uw_data          (uw_data),
                .uw_strb          (uw_strb),
                .uw_last          (uw_last),
                .uw_done_valid    (uw_done_valid),
                .uw_done_resp     (uw_done_resp),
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
                .ue_resp          (ue_resp),
                .ue_done_valid    (ue_done_valid),
                .ue_done_resp     (ue_done_resp)
            );

        end else begin : g_no_update
            assign update_q_busy     = {(`LG_NUM_QUEUES) {1'b0}};
            assign haz_release_valid = 1'b0;
            assign haz_release_slot  = {(`LG_USLOT_W) {1'b0}};
            assign upd_present       = 1'b0;
            assign ujob_ready        = 1'b0;
            assign ujob_done_valid   = 1'b0;
            assign ujob_done_job     = {(`LG_JOB_W) {1'b0}};
            assign ujob_done_status  = {8{1'b0}};
            assign ujob_done_count   = {(`LG_UPD_COUNT_W) {1'b0}};
            assign ujob_done_errors  = {(`LG_UPD_COUNT_W) {1'b0}};
            assign su_req_valid      = 1'b0;
            assign su_req_addr       = {(`LG_ADDR_W) {1'b0}};
            assign su_req_beats      = {(`LG_BEATS_W) {1'b0}};
            assign su_req_tag        = {(`LG_SR_TAG_W) {1'b0}};
            assign su_req_queue      = {(`LG_QUEUE_W) {1'b0}};
            assign ul_valid          = 1'b0;
            assign ul_slot           = {(`LG_USLOT_W) {1'b0}};
            assign ul_job            = {(`LG_JOB_W) {1'b0}};
            assign ul_table          = {(`LG_TABLE_W) {1'b0}};
            assign ul_gen_slot       = 1'b0;
            assign ul_row            = {(`LG_ROW_W) {1'b0}};
            assign ul_beats          = {(`LG_BEATS_W) {1'b0}};
            assign cv_ready_update   = 1'b1;
            assign uslot_ready       = {(`LG_NUM_USLOTS) {1'b1}};
            assign uw_valid          = 1'b0;
            assign uw_addr           = {(`LG_ADDR_W) {1'b0}};
            assign uw_beats          = {(`LG_BEATS_W) {1'b0}};
            assign uw_data           = {(`LG_DATA_W) {1'b0}};
            assign uw_strb           = {(`LG_STRB_W) {1'b0}};
            assign uw_last           = 1'b0;
            assign uinv_valid        = 1'b0;
            assign uinv_table        = {(`LG_TABLE_W) {1'b0}};
            assign uinv_slot         = 1'b0;
            assign uinv_row          = {(`LG_ROW_W) {1'b0}};
            assign ue_valid          = 1'b0;
            assign ue_job            = {(`LG_JOB_W) {1'b0}};
            assign ue_pos            = {(`LG_POS_W) {1'b0}};
            assign ue_cause          = {(`LG_EC_W) {1'b0}};
            assign ue_resp           = 2'b00;
        end
    endgenerate

endmodule
