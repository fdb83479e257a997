`include "lg_defines.vh"

// Abort progress of lg_reduce at a small size. Lanes 0 and 1 (or lane 0
// alone) carry bags of jobs 0 to 3 (queues 0 and 1) with rows of one readout
// group, or up to two with WIDE_ROWS, and queue 0 is aborted once at a free
// time. Under the fairness assumptions below, ABORT_BOUND cycles after the
// abort no lane holds a bag of queue 0. RECIPROCAL set to 0 keeps row counts
// at 0 and 1, so no MEAN bag waits for the reciprocal.
module lg_reduce_abort_formal #(
    parameter SINK_BOUND  = 2,
    parameter ABORT_BOUND = 96,
    parameter RECIPROCAL  = 1,
    parameter USED_LANES  = 2,
    parameter WIDE_ROWS   = 0
) (
    input wire       clk,
    input wire       rst_n,
    input wire       abort,
    input wire       frm_valid,
    input wire       frm_lane_low,
    input wire [1:0] frm_job_low,
    input wire       jctx_valid,
    input wire [1:0] jctx_job,
    input wire [1:0] jctx_pool,
    input wire       jctx_wide,
    input wire       cv_valid,
    input wire       cv_update,
    input wire       cv_lane_low,
    input wire       cv_group_low,
    input wire [1:0] cv_halves,
    input wire       cv_first,
    input wire       cv_end,
    input wire [1:0] cv_count_low,
    input wire       cv_error,
    input wire       ro_req_valid,
    input wire       ro_req_lane_low,
    input wire       ro_req_discard,
    input wire       ro_ready
);

  localparam LANES = `LG_NUM_LANES;
  localparam JOBS = 4;
  localparam HALF = `LG_LANES / 2;

  // Narrowed inputs. Rows have 64 elements, or 128 with WIDE_ROWS, and only
  // the control fields of a chunk are free.
  wire frm_lane_bit = USED_LANES > 1 && frm_lane_low;
  wire cv_lane_bit = USED_LANES > 1 && cv_lane_low;
  wire ro_req_lane_bit = USED_LANES > 1 && ro_req_lane_low;
  wire [`LG_LANE_W-1:0] frm_lane = {{(`LG_LANE_W - 1) {1'b0}}, frm_lane_bit};
  wire [`LG_LANE_W-1:0] cv_lane = {{(`LG_LANE_W - 1) {1'b0}}, cv_lane_bit};
  wire [`LG_GROUP_W-1:0] cv_group = {{(`LG_GROUP_W - 1) {1'b0}}, cv_group_low};
  wire [`LG_LANES-1:0] cv_mask = {{HALF{cv_halves[1]}}, {HALF{cv_halves[0]}}};
  wire [1:0] count_low = RECIPROCAL != 0 ? cv_count_low : {1'b0, cv_count_low[0]};
  wire [`LG_BAGLEN_W-1:0] cv_count = {{(`LG_BAGLEN_W - 2) {1'b0}}, count_low};
  wire [`LG_EC_W-1:0] cv_cause = cv_error ? `LG_EC_ROW_READ : `LG_EC_NONE;
  wire [`LG_LANE_W-1:0] ro_req_lane = {{(`LG_LANE_W - 1) {1'b0}}, ro_req_lane_bit};

  // Admission writes each job's context once, into a free slot, and sets
  // its valid bit on the same edge, so a job's pooling and dimension are
  // fixed from then on. Jobs stay valid to the end.
  reg [JOBS-1:0] job_valid;
  wire [`LG_DIM_W-1:0] jctx_dim = (WIDE_ROWS != 0 && jctx_wide) ? 11'd128 : 11'd64;
  wire [`LG_XR_W-1:0] jctx_info = {jctx_dim, jctx_pool};
  integer j;

  always @(posedge clk) begin
    if (!rst_n) job_valid <= {JOBS{1'b0}};
    else if (jctx_valid) job_valid[jctx_job] <= 1'b1;
  end

  // Abort of queue 0, once
  reg aborted;
  wire abort_now = rst_n && abort && !aborted;
  wire [`LG_NUM_QUEUES-1:0] abort_mask = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1};

  wire [`LG_NUM_QUEUES-1:0] reduce_q_busy;
  wire cv_ready_reduce;
  wire [LANES-1:0] lane_done;
  wire ro_req_ready;
  wire ro_valid;
  wire ro_last;

  lg_reduce #(
      .NUM_JOBS(JOBS),
      .JOB_W   (2)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_valid    (abort_now),
      .abort_mask     (abort_mask),
      .reduce_q_busy  (reduce_q_busy),
      .jctx_valid     (jctx_valid),
      .jctx_job       (jctx_job),
      .jctx_info      (jctx_info),
      .job_valid      (job_valid),
      .frm_valid      (frm_valid),
      .frm_lane       (frm_lane),
      .frm_job        (frm_job_low),
      .frm_bag        ({`LG_BAG_W{1'b0}}),
      .cv_valid       (cv_valid),
      .cv_lane        (cv_lane),
      .cv_job         (2'b00),
      .cv_update      (cv_update),
      .cv_uslot       ({`LG_USLOT_W{1'b0}}),
      .cv_group       (cv_group),
      .cv_mask        (cv_mask),
      .cv_first       (cv_first),
      .cv_last        (1'b0),
      .cv_data        ({`LG_LANE_DATA_W{1'b0}}),
      .cv_weight      (32'h3F800000),
      .cv_end         (cv_end),
      .cv_count       (cv_count),
      .cv_cause       (cv_cause),
      .cv_resp        (2'b00),
      .cv_pos         ({`LG_POS_W{1'b0}}),
      .cv_ready_reduce(cv_ready_reduce),
      .acc_busy       (),
      .lane_done      (lane_done),
      .lane_cause     (),
      .lane_resp      (),
      .lane_pos       (),
      .ro_req_valid   (ro_req_valid),
      .ro_req_ready   (ro_req_ready),
      .ro_req_lane    (ro_req_lane),
      .ro_req_discard (ro_req_discard),
      .ro_valid       (ro_valid),
      .ro_ready       (ro_ready),
      .ro_lane        (),
      .ro_group       (),
      .ro_data        (),
      .ro_mask        (),
      .ro_last        (ro_last)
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

  // Bags open from framing until their end marker is taken
  wire cv_take = cv_valid && !cv_update && cv_ready_reduce;
  reg [USED_LANES-1:0] bag_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted  <= 1'b0;
      bag_open <= {USED_LANES{1'b0}};
    end else begin
      if (abort_now) aborted <= 1'b1;
      if (cv_take && cv_end) bag_open[cv_lane_bit] <= 1'b0;
      if (frm_valid) bag_open[frm_lane_bit] <= 1'b1;
    end
  end

  // What lg_index, lg_assemble and lg_output promise. A lane is framed only
  // once lg_output has freed it, and queue 0 frames nothing once its abort is
  // raised. Chunks and the end marker come only for an open bag. A readout
  // is requested only for a finished lane.
  always @(*) begin
    if (reset_seen) begin
      if (jctx_valid) assume (!job_valid[jctx_job]);
      if (frm_valid) begin
        assume (job_valid[frm_job_low]);
        assume (!u_dut.lane_active_reg[frm_lane]);
        assume (!((aborted || abort) && frm_job_low[1] == 1'b0));
      end
      if (cv_valid && !cv_update) assume (bag_open[cv_lane_bit] && u_dut.lane_active_reg[cv_lane]);
      if (ro_req_valid) assume (lane_done[ro_req_lane]);
    end
  end

  // Fairness. lg_output requests a finished lane within SINK_BOUND idle
  // cycles and passes over a finished lane at most once, and it takes each
  // readout group within SINK_BOUND cycles.
  reg [7:0] req_wait;
  reg [7:0] out_wait;
  reg [USED_LANES-1:0] passed;
  wire req_take = ro_req_valid && ro_req_ready;
  wire any_done = |lane_done[USED_LANES-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_wait <= 8'd0;
      out_wait <= 8'd0;
      passed   <= {USED_LANES{1'b0}};
    end else begin
      req_wait <= (ro_req_ready && any_done && !req_take) ? req_wait + 8'd1 : 8'd0;
      out_wait <= (ro_valid && !ro_ready) ? out_wait + 8'd1 : 8'd0;
      for (j = 0; j < USED_LANES; j = j + 1) begin
        if (req_take && ro_req_lane_bit == j) passed[j] <= 1'b0;
        else if (req_take && lane_done[j]) passed[j] <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (reset_seen) begin
      if (req_wait >= SINK_BOUND - 1 && ro_req_ready && any_done) assume (ro_req_valid);
      for (j = 0; j < USED_LANES; j = j + 1) begin
        if (passed[j] && ro_req_valid) assume (ro_req_lane_bit == j);
      end
      if (out_wait >= SINK_BOUND - 1 && ro_valid) assume (ro_ready);
    end
  end

  // Cycles since the abort
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n || !aborted) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
  end

  // Lanes that hold a bag of queue 0
  reg queue_held;
  integer l;

  always @(*) begin
    queue_held = reduce_q_busy[0];
    for (l = 0; l < LANES; l = l + 1) begin
      if (u_dut.lane_job_reg[l][1] == 1'b0 &&
          (u_dut.lane_active_reg[l] || u_dut.lane_closing_reg[l] || u_dut.lane_done_reg[l] ||
           u_dut.recip_need_reg[l]))
        queue_held = 1'b1;
    end
  end

  // Lanes caught by the abort, from the abort until their free, as the
  // concurrent checker follows them
  reg [LANES-1:0] lane_held;
  reg [7:0] lane_age[0:LANES-1];

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (!rst_n || (u_dut.free_valid && u_dut.free_lane == l)) begin
        lane_held[l] <= 1'b0;
        lane_age[l]  <= 8'd0;
      end else if (lane_held[l]) begin
        if (lane_age[l] != 8'hff) lane_age[l] <= lane_age[l] + 8'd1;
      end else if (abort_now && u_dut.lane_active_reg[l] && u_dut.lane_job_reg[l][1] == 1'b0) begin
        lane_held[l] <= 1'b1;
        lane_age[l]  <= 8'd0;
      end
    end
  end

  // Progress
  always @(*) begin
    if (reset_seen) begin
      if (aborted && since >= ABORT_BOUND) assert (!queue_held);
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_held[l]) assert (lane_age[l] < ABORT_BOUND);
      end
    end
  end

  // Reachability
  always @(*) begin
    if (reset_seen) begin
      cover (aborted && since == 8'd24 && queue_held);
      cover (aborted && since == 8'd4 && reduce_q_busy[1] && queue_held);
    end
  end

endmodule
