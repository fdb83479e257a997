`include "lg_defines.vh"

// Abort progress of lg_output at a small size. Jobs 0 and 1 (queue 0) and 2
// and 3 (queue 1) are admitted at free times, each with one context write,
// and send bags to lanes 0 to USED_LANES-1. Queue 0 is aborted once at a
// free time. Under the fairness assumptions below, ABORT_BOUND cycles after
// the abort output_q_busy[0] is low, and every lane that held a bag of
// queue 0 at the abort has been freed.
module lg_output_abort_formal #(
    parameter USED_LANES  = 2,
    parameter MEM_BOUND   = 2,
    parameter SINK_BOUND  = 2,
    parameter DONE_BOUND  = 4,
    parameter ABORT_BOUND = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire        abort,
    input wire        jctx_valid,
    input wire [ 1:0] jctx_job,
    input wire        jctx_stream,
    input wire        jctx_bf16,
    input wire [ 3:0] jctx_dim_low,
    input wire [ 9:0] jctx_base_low,
    input wire        frm_valid,
    input wire [ 1:0] frm_lane_low,
    input wire [ 1:0] frm_job,
    input wire [ 3:0] done_set,
    input wire [ 3:0] done_error,
    input wire        ro_valid,
    input wire        awready,
    input wire        wready,
    input wire        bvalid,
    input wire [ 1:0] bid_low,
    input wire        bresp_bad,
    input wire        tready,
    input wire        cmp_valid,
    input wire        cmp_queue_low,
    input wire        uw_valid,
    input wire        ue_valid,
    input wire [ 1:0] ue_job
);

  localparam LANES = `LG_NUM_LANES;
  localparam JOBS = 4;
  localparam JOB_W = 2;
  localparam COUNT_W = 4;
  localparam FIFO_DEPTH = 8;
  localparam CTX_READS = 3;

  integer j;
  integer l;

  // Context write. A slot is written once and its job stays valid to the
  // end of the trace, so its fields never change after the write. Rows are
  // 4 to 64 elements, so every readout is one group. The stride is zero, so
  // every bag of a job writes at the job's base.
  reg [JOBS-1:0] job_valid;
  reg [`LG_XO_W-1:0] jctx_info;

  always @(posedge clk) begin
    if (!rst_n) job_valid <= {JOBS{1'b0}};
    else if (jctx_valid) job_valid[jctx_job] <= 1'b1;
  end

  always @(*) begin
    jctx_info = {`LG_XO_W{1'b0}};
    jctx_info[`LG_XO_OUT_STREAM] = jctx_stream;
    jctx_info[`LG_XO_OUT_BF16] = jctx_bf16;
    jctx_info[`LG_XO_TBL_DIM+:`LG_DIM_W] = {4'd0, {1'b0, jctx_dim_low} + 5'd1, 2'b00};
    jctx_info[`LG_XO_OUT_BASE+2+:10] = jctx_base_low;
  end

  // Abort of queue 0, once
  reg aborted;
  wire abort_now = rst_n && abort && !aborted;
  wire [`LG_NUM_QUEUES-1:0] abort_mask = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1};

  // Narrowed inputs
  wire [1:0] lane_low = USED_LANES > 2 ? frm_lane_low : {1'b0, frm_lane_low[0]};
  wire [`LG_LANE_W-1:0] frm_lane = {{(`LG_LANE_W - 2) {1'b0}}, lane_low};
  wire [`LG_WR_ID_W-1:0] bid = {{(`LG_WR_ID_W - 2) {1'b0}}, bid_low};
  wire [`LG_QUEUE_W-1:0] cmp_queue = {{(`LG_QUEUE_W - 1) {1'b0}}, cmp_queue_low};

  // Bags framed per job, which is each bag's number
  reg [COUNT_W-1:0] framed[0:JOBS-1];
  wire [`LG_BAG_W-1:0] frm_bag = {{(`LG_BAG_W - COUNT_W) {1'b0}}, framed[frm_job]};

  // lg_reduce lanes: open from framing until done, done until the readout
  // request, then one readout of one group at a time
  reg [LANES-1:0] open;
  reg [LANES-1:0] done;
  reg [LANES*`LG_EC_W-1:0] cause;
  reg [JOB_W-1:0] lane_job[0:LANES-1];
  reg reading;
  wire ro_req_valid;
  wire ro_req_ready = !reading;
  wire [`LG_LANE_W-1:0] ro_req_lane;
  wire ro_req_discard;
  wire ro_ready;
  wire ro_req_take = ro_req_valid && ro_req_ready;
  wire [USED_LANES-1:0] done_now = done_set[USED_LANES-1:0] & open[USED_LANES-1:0];

  // Write port and sink
  wire m_axi_wr_awvalid;
  wire [`LG_WR_ID_W-1:0] m_axi_wr_awid;
  wire m_axi_wr_wvalid;
  wire m_axi_wr_wlast;
  wire m_axi_wr_bready;
  wire m_axis_tvalid;
  wire cmp_ready;
  wire uw_ready;
  wire ue_ready;
  wire [`LG_NUM_QUEUES-1:0] output_q_busy;
  wire lane_free_valid;
  wire [`LG_LANE_W-1:0] lane_free_lane;

  lg_output #(
      .NUM_JOBS(JOBS),
      .JOB_W   (JOB_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(awready),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awaddr (),
      .m_axi_wr_awlen  (),
      .m_axi_wr_awsize (),
      .m_axi_wr_awburst(),
      .m_axi_wr_awcache(),
      .m_axi_wr_awprot (),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (wready),
      .m_axi_wr_wdata  (),
      .m_axi_wr_wstrb  (),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_bvalid (bvalid),
      .m_axi_wr_bready (m_axi_wr_bready),
      .m_axi_wr_bid    (bid),
      .m_axi_wr_bresp  (bresp_bad ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (tready),
      .m_axis_tdata    (),
      .m_axis_tkeep    (),
      .m_axis_tlast    (),
      .m_axis_tuser    (),
      .abort_valid     (abort_now),
      .abort_mask      (abort_mask),
      .output_q_busy   (output_q_busy),
      .jctx_valid      (jctx_valid),
      .jctx_job        (jctx_job),
      .jctx_info       (jctx_info),
      .job_valid       (job_valid),
      .bag_done_valid  (),
      .bag_done_job    (),
      .bag_done_err    (),
      .cmp_valid       (cmp_valid),
      .cmp_ready       (cmp_ready),
      .cmp_queue       (cmp_queue),
      .cmp_addr        ({`LG_ADDR_W{1'b0}}),
      .cmp_data        ({`LG_CR_W{1'b0}}),
      .cmp_done_valid  (),
      .cmp_done_queue  (),
      .cmp_done_resp   (),
      .frm_valid       (frm_valid),
      .frm_lane        (frm_lane),
      .frm_job         (frm_job),
      .frm_bag         (frm_bag),
      .lane_free_valid (lane_free_valid),
      .lane_free_lane  (lane_free_lane),
      .lane_done       (done),
      .lane_cause      (cause),
      .lane_resp       ({(LANES * 2) {1'b0}}),
      .lane_pos        ({(LANES * `LG_POS_W) {1'b0}}),
      .ro_req_valid    (ro_req_valid),
      .ro_req_ready    (ro_req_ready),
      .ro_req_lane     (ro_req_lane),
      .ro_req_discard  (ro_req_discard),
      .ro_valid        (ro_valid),
      .ro_ready        (ro_ready),
      .ro_lane         ({`LG_LANE_W{1'b0}}),
      .ro_group        ({`LG_GROUP_W{1'b0}}),
      .ro_mask         ({`LG_LANES{1'b1}}),
      .ro_data         ({`LG_LANE_DATA_W{1'b0}}),
      .ro_last         (1'b1),
      .uw_valid        (uw_valid),
      .uw_ready        (uw_ready),
      .uw_addr         ({`LG_ADDR_W{1'b0}}),
      .uw_beats        ({{(`LG_BEATS_W - 1) {1'b0}}, 1'b1}),
      .uw_data         ({`LG_DATA_W{1'b0}}),
      .uw_strb         ({`LG_STRB_W{1'b1}}),
      .uw_last         (1'b1),
      .uw_done_valid   (),
      .uw_done_resp    (),
      .ue_valid        (ue_valid),
      .ue_ready        (ue_ready),
      .ue_job          (ue_job),
      .ue_pos          ({`LG_POS_W{1'b0}}),
      .ue_cause        (`LG_EC_ROW_READ),
      .ue_resp         (2'b00),
      .ue_done_valid   (),
      .ue_done_resp    ()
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

  // Memory: bursts whose AW has been taken, in order, and per write ID the
  // bursts whose last beat has been taken and that wait for their response
  reg [1:0] aw_fifo[0:FIFO_DEPTH-1];
  reg [3:0] aw_count;
  reg [3:0] b_owed[0:3];
  wire aw_take = m_axi_wr_awvalid && awready;
  wire w_last_take = m_axi_wr_wvalid && wready && m_axi_wr_wlast;
  wire b_take = bvalid && m_axi_wr_bready;
  wire any_owed = (b_owed[0] != 4'd0) || (b_owed[1] != 4'd0) || (b_owed[2] != 4'd0) ||
      (b_owed[3] != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 4'd0;
      for (j = 0; j < 4; j = j + 1) b_owed[j] <= 4'd0;
    end else begin
      if (w_last_take) begin
        for (j = 0; j < FIFO_DEPTH - 1; j = j + 1) aw_fifo[j] <= aw_fifo[j+1];
      end
      if (aw_take) aw_fifo[aw_count-{3'd0, w_last_take}] <= m_axi_wr_awid[1:0];
      aw_count <= aw_count + {3'd0, aw_take} - {3'd0, w_last_take};
      for (j = 0; j < 4; j = j + 1) begin
        b_owed[j] <= b_owed[j] + {3'd0, w_last_take && aw_fifo[0] == j} -
            {3'd0, b_take && bid_low == j};
      end
    end
  end

  // Held handshakes: what the harness offers stays offered until taken
  reg last_bvalid;
  reg [1:0] last_bid;
  reg last_bresp;
  reg last_ro_valid;
  reg last_cmp_valid;
  reg last_cmp_queue;
  reg last_uw_valid;
  reg last_ue_valid;
  reg [1:0] last_ue_job;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_bvalid    <= 1'b0;
      last_ro_valid  <= 1'b0;
      last_cmp_valid <= 1'b0;
      last_uw_valid  <= 1'b0;
      last_ue_valid  <= 1'b0;
    end else begin
      last_bvalid    <= bvalid && !m_axi_wr_bready;
      last_ro_valid  <= ro_valid && !ro_ready;
      last_cmp_valid <= cmp_valid && !cmp_ready;
      last_uw_valid  <= uw_valid && !uw_ready;
      last_ue_valid  <= ue_valid && !ue_ready;
    end
    last_bid       <= bid_low;
    last_bresp     <= bresp_bad;
    last_cmp_queue <= cmp_queue_low;
    last_ue_job    <= ue_job;
  end

  // Harness state
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      open    <= {LANES{1'b0}};
      done    <= {LANES{1'b0}};
      cause   <= {(LANES * `LG_EC_W) {1'b0}};
      reading <= 1'b0;
      for (j = 0; j < JOBS; j = j + 1) framed[j] <= {COUNT_W{1'b0}};
    end else begin
      if (abort_now) aborted <= 1'b1;
      for (l = 0; l < USED_LANES; l = l + 1) begin
        if (done_now[l]) begin
          open[l] <= 1'b0;
          done[l] <= 1'b1;
          cause[l*`LG_EC_W+:`LG_EC_W] <= done_error[l] ? `LG_EC_ROW_READ : `LG_EC_NONE;
        end
      end
      if (ro_req_take) begin
        done[ro_req_lane] <= 1'b0;
        if (!ro_req_discard) reading <= 1'b1;
      end
      if (ro_valid && ro_ready) reading <= 1'b0;
      if (frm_valid) begin
        open[frm_lane] <= 1'b1;
        done[frm_lane] <= 1'b0;
        lane_job[frm_lane] <= frm_job;
        framed[frm_job] <= framed[frm_job] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !aborted) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
  end

  // Interface rules. lg_queue writes a context only into a free slot and
  // admits nothing of queue 0 from the abort on. lg_index frames a lane only
  // after lg_output has freed it, bags of admitted jobs only, a job's bags in
  // order, and nothing of queue 0 from the abort on. lg_update reports
  // errors only for admitted jobs.
  // lg_reduce raises lane_done only for an open lane and sends one group
  // for each readout. lg_queue offers no new completion record of queue 0
  // after the abort. The memory takes a last beat only after its burst's AW
  // and answers only a burst whose last beat it has taken.
  always @(*) begin
    if (reset_seen) begin
      if (jctx_valid) begin
        assume (!job_valid[jctx_job]);
        assume (!((aborted || abort) && jctx_job[1] == 1'b0));
      end
      if (frm_valid) begin
        assume (job_valid[frm_job]);
        assume (!u_dut.lane_busy_reg[frm_lane] && !open[frm_lane] && !done[frm_lane]);
        assume (framed[frm_job] != {COUNT_W{1'b1}});
        assume (!((aborted || abort) && frm_job[1] == 1'b0));
      end
      if (ro_valid) assume (reading);
      if (ue_valid) assume (job_valid[ue_job]);
      if (cmp_valid && !last_cmp_valid && (aborted || abort)) assume (cmp_queue_low);
      if (wready) assume (aw_count != 4'd0);
      if (bvalid) assume (b_owed[bid_low] != 4'd0);
      assume (aw_count < FIFO_DEPTH);

      if (last_bvalid) assume (bvalid && bid_low == last_bid && bresp_bad == last_bresp);
      if (last_ro_valid) assume (ro_valid);
      if (last_cmp_valid) assume (cmp_valid && cmp_queue_low == last_cmp_queue);
      if (last_uw_valid) assume (uw_valid);
      if (last_ue_valid) assume (ue_valid && ue_job == last_ue_job);
    end
  end

  // Fairness. The memory takes AW and W and answers within MEM_BOUND
  // cycles, the sink takes a beat within SINK_BOUND cycles, lg_reduce sends
  // each readout group within MEM_BOUND cycles, and every lane of queue 0
  // still open at the abort is done within DONE_BOUND cycles of it.
  reg [7:0] aw_wait;
  reg [7:0] w_wait;
  reg [7:0] b_wait;
  reg [7:0] t_wait;
  reg [7:0] ro_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 8'd0;
      w_wait  <= 8'd0;
      b_wait  <= 8'd0;
      t_wait  <= 8'd0;
      ro_wait <= 8'd0;
    end else begin
      aw_wait <= (m_axi_wr_awvalid && !awready) ? aw_wait + 8'd1 : 8'd0;
      w_wait  <= (m_axi_wr_wvalid && aw_count != 4'd0 && !wready) ? w_wait + 8'd1 : 8'd0;
      b_wait  <= (any_owed && !bvalid) ? b_wait + 8'd1 : 8'd0;
      t_wait  <= (m_axis_tvalid && !tready) ? t_wait + 8'd1 : 8'd0;
      ro_wait <= (reading && !ro_valid) ? ro_wait + 8'd1 : 8'd0;
    end
  end

  always @(*) begin
    if (reset_seen) begin
      if (aw_wait >= MEM_BOUND - 1 && m_axi_wr_awvalid) assume (awready);
      if (w_wait >= MEM_BOUND - 1 && m_axi_wr_wvalid && aw_count != 4'd0) assume (wready);
      if (b_wait >= MEM_BOUND - 1 && any_owed) assume (bvalid);
      if (t_wait >= SINK_BOUND - 1 && m_axis_tvalid) assume (tready);
      if (ro_wait >= MEM_BOUND - 1 && reading) assume (ro_valid);
      for (l = 0; l < USED_LANES; l = l + 1) begin
        if (aborted && since >= DONE_BOUND - 1 && open[l] && lane_job[l][1] == 1'b0)
          assume (done_set[l]);
      end
    end
  end

  // Lanes caught by the abort, from the abort until their free
  reg [LANES-1:0] lane_held;
  reg [7:0] lane_age[0:LANES-1];

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (!rst_n || (lane_free_valid && lane_free_lane == l)) begin
        lane_held[l] <= 1'b0;
        lane_age[l]  <= 8'd0;
      end else if (lane_held[l]) begin
        if (lane_age[l] != 8'hff) lane_age[l] <= lane_age[l] + 8'd1;
      end else if (abort_now && u_dut.lane_busy_reg[l] && u_dut.lane_job_reg[l][1] == 1'b0) begin
        lane_held[l] <= 1'b1;
        lane_age[l]  <= 8'd0;
      end
    end
  end

  // Progress, and context reads at admitted jobs only
  always @(*) begin
    if (reset_seen) begin
      for (j = 0; j < CTX_READS; j = j + 1) begin
        if (u_dut.ctx_rd_valid[j]) assert (job_valid[u_dut.ctx_rd_job[j*JOB_W+:JOB_W]]);
      end
      if (aborted && since >= ABORT_BOUND) assert (!output_q_busy[0]);
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_held[l]) assert (lane_age[l] < ABORT_BOUND);
      end
    end
  end

  // Reachability: the abort meets a lane of queue 0, a result of queue 0
  // waiting for its response, and work of both queues
  always @(*) begin
    if (reset_seen) begin
      cover (abort_now && u_dut.lane_busy_reg[0] && u_dut.lane_job_reg[0][1] == 1'b0 &&
             u_dut.lane_busy_reg[1] && u_dut.lane_job_reg[1][1] == 1'b1);
      cover (abort_now && u_dut.u_resp.pend_reg[0] != 8'd0 && u_dut.eng_state_reg != 3'd0);
      cover (aborted && since == 8'd16 && output_q_busy[0]);
    end
  end

endmodule
