`include "lg_defines.vh"

// Abort progress of lg_assemble at a small size. Lanes 0 and 1 (or lane 0
// alone) carry bags of jobs 0 to 3 (queues 0 and 1) in windows of 8 slots,
// and queue 0 is aborted once at a free time. Under the sink and accumulator
// fairness below, ABORT_BOUND cycles after the abort no window lane and no
// delivery context holds work of queue 0.
module lg_assemble_abort_formal #(
    parameter SINK_BOUND  = 2,
    parameter ACC_BOUND   = 3,
    parameter ABORT_BOUND = 40,
    parameter USED_LANES  = 2,
    parameter OPEN_LIMIT  = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       abort,
    input wire [3:0] job_relaxed,
    input wire [3:0] job_wide,
    input wire [3:0] job_fp32,
    input wire       jctx_valid,
    input wire [1:0] jctx_job,
    input wire       frm_valid,
    input wire       frm_lane_low,
    input wire [1:0] frm_job,
    input wire       frm_bank,
    input wire       win_valid,
    input wire       win_lane_low,
    input wire [2:0] win_slot,
    input wire       win_end,
    input wire       wk_valid,
    input wire       wk_lane_low,
    input wire       wk_bank,
    input wire [2:0] wk_slot,
    input wire       wk_error,
    input wire       dl_ready,
    input wire [7:0] acc_raise
);

  localparam LANES = `LG_NUM_LANES;
  localparam JOBS = 4;
  localparam JOB_W = 2;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam KEYS = 4;
  localparam ACC_W = `LG_NUM_LANES * `LG_NUM_GROUPS * 2;

  integer l;
  integer k;
  integer s;

  // Reset in the first cycle only
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
    if (reset_seen) assume (rst_n);
  end

  // Job fields, fixed from reset. Rows are FP32 of 32 or 64 elements or BF16 of 64
  // or 128, so a row has one or two chunks.
  reg [3:0] relaxed_reg;
  reg [3:0] wide_reg;
  reg [3:0] fp32_reg;

  always @(posedge clk) begin
    if (!reset_seen) begin
      relaxed_reg <= job_relaxed;
      wide_reg    <= job_wide;
      fp32_reg    <= job_fp32;
    end
  end

  // Admission writes each job's context once, into a free slot, and sets
  // its valid bit on the same edge. Jobs stay valid to the end.
  reg [JOBS-1:0] job_valid;
  reg [`LG_XA_W-1:0] jctx_info;

  always @(posedge clk) begin
    if (!rst_n) job_valid <= {JOBS{1'b0}};
    else if (jctx_valid) job_valid[jctx_job] <= 1'b1;
  end

  always @(*) begin
    jctx_info = {`LG_XA_W{1'b0}};
    jctx_info[`LG_XA_RELAXED] = relaxed_reg[jctx_job];
    jctx_info[`LG_XA_TBL_FMT+:`LG_FMT_W] = fp32_reg[jctx_job] ? `LG_FMT_FP32 : `LG_FMT_BF16;
    jctx_info[`LG_XA_TBL_DIM+:`LG_DIM_W] =
        fp32_reg[jctx_job] ? (wide_reg[jctx_job] ? 11'd64 : 11'd32) : (wide_reg[jctx_job] ? 11'd128 : 11'd64);
  end

  // Abort of queue 0, once
  reg aborted;
  wire abort_now = rst_n && abort && !aborted;
  wire [`LG_NUM_QUEUES-1:0] abort_mask = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1};

  // Narrowed messages
  wire frm_lane_bit = USED_LANES > 1 && frm_lane_low;
  wire win_lane_bit = USED_LANES > 1 && win_lane_low;
  wire wk_lane_bit = USED_LANES > 1 && wk_lane_low;
  wire [`LG_LANE_W-1:0] frm_lane = {{(`LG_LANE_W - 1) {1'b0}}, frm_lane_bit};
  wire [`LG_LANE_W-1:0] win_lane = {{(`LG_LANE_W - 1) {1'b0}}, win_lane_bit};

  // Lane waiter number: update flag, lane, then bank and slot at the bottom
  reg [`LG_WAITER_W-1:0] wk_waiter;

  always @(*) begin
    wk_waiter = {`LG_WAITER_W{1'b0}};
    wk_waiter[`LG_WAITER_W-2-:`LG_LANE_W] = {{(`LG_LANE_W - 1) {1'b0}}, wk_lane_bit};
    wk_waiter[SLOT_W] = wk_bank;
    wk_waiter[SLOT_W-1:0] = wk_slot;
  end

  reg [ACC_W-1:0] acc_busy;
  wire [`LG_NUM_QUEUES-1:0] assemble_q_busy;
  wire [2*LANES-1:0] lane_bank_idle;
  wire [LANES-1:0] lane_stop;
  wire wk_ready;
  wire dl_valid;
  wire [`LG_LANE_W-1:0] dl_lane;
  wire dl_update;
  wire [`LG_GROUP_W-1:0] dl_group;
  wire dl_half;
  wire dl_end;

  lg_assemble #(
      .NUM_JOBS (JOBS),
      .JOB_W    (JOB_W),
      .WIN_SLOTS(SLOTS),
      .WIN_W    (SLOT_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_valid    (abort_now),
      .abort_mask     (abort_mask),
      .assemble_q_busy(assemble_q_busy),
      .jctx_valid     (jctx_valid),
      .jctx_job       (jctx_job),
      .jctx_info      (jctx_info),
      .job_valid      (job_valid),
      .entry_orphan   ({`LG_NUM_ENTRIES{1'b0}}),
      .entry_nofill   ({`LG_NUM_ENTRIES{1'b0}}),
      .l0_valid       (1'b0),
      .l0_entry       ({`LG_ENTRY_W{1'b0}}),
      .l0_addr        ({`LG_LAND_ADDR_W{1'b0}}),
      .l0_data        ({`LG_DATA_W{1'b0}}),
      .l0_resp        (2'b00),
      .l0_beats       ({`LG_BEATS_W{1'b0}}),
      .l1_valid       (1'b0),
      .l1_entry       ({`LG_ENTRY_W{1'b0}}),
      .l1_addr        ({`LG_LAND_ADDR_W{1'b0}}),
      .l1_data        ({`LG_DATA_W{1'b0}}),
      .l1_resp        (2'b00),
      .l1_beats       ({`LG_BEATS_W{1'b0}}),
      .lc_valid       (1'b0),
      .lc_ready       (),
      .lc_entry       ({`LG_ENTRY_W{1'b0}}),
      .lc_addr        ({`LG_LAND_ADDR_W{1'b0}}),
      .lc_pair        (1'b0),
      .lc_data        ({(2 * `LG_DATA_W) {1'b0}}),
      .lc_resp        (2'b00),
      .lc_beats       ({`LG_BEATS_W{1'b0}}),
      .drop_valid     (1'b0),
      .drop_entry     ({`LG_ENTRY_W{1'b0}}),
      .drop_beats     ({`LG_BEATS_W{1'b0}}),
      .drop_total     ({`LG_BEATS_W{1'b0}}),
      .ld_valid       (),
      .ld_entry       (),
      .ld_error       (),
      .ld_resp        (),
      .ld_ready       (1'b1),
      .wk_valid       (wk_valid),
      .wk_ready       (wk_ready),
      .wk_waiter      (wk_waiter),
      .wk_entry       ({`LG_ENTRY_W{1'b0}}),
      .wk_chunk       ({`LG_CHUNK_W{1'b0}}),
      .wk_error       (wk_error),
      .wk_resp        (wk_error ? 2'b10 : 2'b00),
      .dd_valid       (),
      .dd_entry       (),
      .win_valid      (win_valid),
      .win_lane       (win_lane),
      .win_slot       (win_slot),
      .win_end        (win_end),
      .win_weight     (32'd0),
      .win_offset     (6'd0),
      .win_count      ({`LG_BAGLEN_W{1'b0}}),
      .win_cause      (`LG_EC_NONE),
      .win_resp       (2'b00),
      .win_pos        ({`LG_POS_W{1'b0}}),
      .ul_valid       (1'b0),
      .ul_ready       (1'b0),
      .ul_slot        ({`LG_USLOT_W{1'b0}}),
      .ul_job         ({JOB_W{1'b0}}),
      .ul_row         ({`LG_ROW_W{1'b0}}),
      .frm_valid      (frm_valid),
      .frm_lane       (frm_lane),
      .frm_job        (frm_job),
      .frm_bank       (frm_bank),
      .frm_bag        ({`LG_BAG_W{1'b0}}),
      .win_retire     (),
      .lane_stop      (lane_stop),
      .lane_bank_idle (lane_bank_idle),
      .dl_valid       (dl_valid),
      .dl_ready       (dl_ready),
      .dl_lane        (dl_lane),
      .dl_job         (),
      .dl_update      (dl_update),
      .dl_uslot       (),
      .dl_group       (dl_group),
      .dl_half        (dl_half),
      .dl_mask        (),
      .dl_first       (),
      .dl_last        (),
      .dl_fmt         (),
      .dl_data        (),
      .dl_weight      (),
      .dl_scale       (),
      .dl_bias        (),
      .dl_end         (dl_end),
      .dl_count       (),
      .dl_cause       (),
      .dl_resp        (),
      .dl_pos         (),
      .acc_busy       (acc_busy),
      .l0_hold        (),
      .l1_hold        ()
  );

  // Lane state seen by lg_index
  wire dl_take = dl_valid && dl_ready && !dl_update;
  wire wk_take = wk_valid && wk_ready;
  wire [USED_LANES-1:0] lane_bank;
  wire [USED_LANES-1:0] lane_drop;
  wire [JOB_W-1:0] lane_job[0:USED_LANES-1];

  genvar g;
  generate
    for (g = 0; g < USED_LANES; g = g + 1) begin : g_used
      assign lane_bank[g] = u_dut.u_window.lane_bank_reg[g];
      assign lane_drop[g] = u_dut.u_window.lane_drop_reg[g];
      assign lane_job[g]  = u_dut.u_window.lane_job_reg[g];
    end
  endgenerate

  // Per lane: a bag is open from its frame to its end marker, its end has
  // left on dl (so lg_reduce and lg_output can free the lane), the next slot
  // to open, and the waiters opened in each bank and not yet walked.
  reg [USED_LANES-1:0] bag_open;
  reg [USED_LANES-1:0] end_out;
  reg [USED_LANES-1:0] first_win;
  reg [SLOT_W-1:0] next_slot[0:USED_LANES-1];
  reg [SLOTS-1:0] waiting[0:2*USED_LANES-1];

  wire win_bank = (frm_valid && frm_lane_bit == win_lane_bit) ? frm_bank : lane_bank[win_lane_bit];

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted   <= 1'b0;
      bag_open  <= {USED_LANES{1'b0}};
      end_out   <= {USED_LANES{1'b1}};
      first_win <= {USED_LANES{1'b0}};
      for (l = 0; l < USED_LANES; l = l + 1) begin
        next_slot[l] <= {SLOT_W{1'b0}};
      end
      for (l = 0; l < 2 * USED_LANES; l = l + 1) begin
        waiting[l] <= {SLOTS{1'b0}};
      end
    end else begin
      if (abort_now) aborted <= 1'b1;

      if (dl_take && dl_end) end_out[dl_lane[0]] <= 1'b1;
      if (win_valid) begin
        first_win[win_lane_bit] <= 1'b0;
        next_slot[win_lane_bit] <= win_slot + 1'b1;
        if (win_end) bag_open[win_lane_bit] <= 1'b0;
      end
      if (frm_valid) begin
        bag_open[frm_lane_bit]  <= !(win_valid && win_lane_bit == frm_lane_bit && win_end);
        end_out[frm_lane_bit]   <= 1'b0;
        first_win[frm_lane_bit] <= !(win_valid && win_lane_bit == frm_lane_bit);
      end

      if (wk_take) waiting[{wk_lane_bit, wk_bank}][wk_slot] <= 1'b0;
      if (win_valid && !win_end) waiting[{win_lane_bit, win_bank}][win_slot] <= 1'b1;
    end
  end

  // What lg_index and lg_track promise. A lane moves to its other bank when
  // that bank is idle, once its bag has ended and the end has left, or at
  // once after an abort. Queue 0 frames nothing and opens no slot once its
  // abort has been broadcast. Slots open in order into empty slots, and a
  // waiter is walked once, after its slot opened. At most OPEN_LIMIT slots of
  // a lane are open at a time. Nothing makes a walk come, so no memory
  // fairness is assumed.
  wire [2:0] win_state = u_dut.u_window.slot_state[3*(win_lane_bit*SLOTS+win_slot)+:3];
  wire win_first = first_win[win_lane_bit] || (frm_valid && frm_lane_bit == win_lane_bit);
  wire [JOB_W-1:0] win_job = (frm_valid && frm_lane_bit == win_lane_bit) ? frm_job : lane_job[win_lane_bit];

  always @(*) begin
    if (reset_seen) begin
      if (jctx_valid) assume (!job_valid[jctx_job]);
      if (frm_valid) begin
        assume (job_valid[frm_job]);
        assume (frm_bank != lane_bank[frm_lane_bit]);
        assume (lane_bank_idle[2*frm_lane_bit+frm_bank]);
        assume ((end_out[frm_lane_bit] && (!bag_open[frm_lane_bit] || lane_stop[frm_lane_bit])) ||
                (aborted && lane_drop[frm_lane_bit] && lane_job[frm_lane_bit][1] == 1'b0));
        assume (!((aborted || abort) && frm_job[1] == 1'b0));
      end
      if (win_valid) begin
        assume ((frm_valid && frm_lane_bit == win_lane_bit) || (bag_open[win_lane_bit] && !lane_stop[win_lane_bit]));
        assume (!(aborted && win_job[1] == 1'b0));
        assume (win_first || win_slot == next_slot[win_lane_bit]);
        assume (win_state == 3'd0 || (frm_valid && frm_lane_bit == win_lane_bit));
        assume ((frm_valid && frm_lane_bit == win_lane_bit) ||
                u_dut.u_window.lane_count_reg[win_lane_bit] < OPEN_LIMIT);
      end
      if (wk_valid) assume (waiting[{wk_lane_bit, wk_bank}][wk_slot]);
    end
  end

  // Sink fairness. lg_convert takes a chunk within SINK_BOUND cycles.
  reg [7:0] sink_wait;

  always @(posedge clk) begin
    if (!rst_n) sink_wait <= 8'd0;
    else sink_wait <= (dl_valid && !dl_ready) ? sink_wait + 8'd1 : 8'd0;
  end

  always @(*) begin
    if (reset_seen && dl_valid && sink_wait >= SINK_BOUND - 1) assume (dl_ready);
  end

  // Accumulator fairness. A key of lg_reduce is busy only within ACC_BOUND
  // cycles of the last chunk delivered to it.
  reg [7:0] acc_age[0:USED_LANES*KEYS-1];
  wire [4:0] dl_key = {dl_group, dl_half};

  always @(posedge clk) begin
    for (k = 0; k < USED_LANES * KEYS; k = k + 1) begin
      if (!rst_n) acc_age[k] <= ACC_BOUND[7:0];
      else if (dl_take && !dl_end && dl_lane[0] == k / KEYS && dl_key == k % KEYS) acc_age[k] <= 8'd0;
      else if (acc_age[k] < ACC_BOUND[7:0]) acc_age[k] <= acc_age[k] + 8'd1;
    end
  end

  always @(*) begin
    acc_busy = {ACC_W{1'b0}};
    for (l = 0; l < USED_LANES; l = l + 1) begin
      for (k = 0; k < KEYS; k = k + 1) begin
        acc_busy[l*`LG_NUM_GROUPS*2+k] = acc_raise[l*KEYS+k] && acc_age[l*KEYS+k] < ACC_BOUND[7:0];
      end
    end
  end

  // Work of queue 0: window lanes and delivery contexts
  reg queue_held;

  always @(*) begin
    queue_held = assemble_q_busy[0];
    for (l = 0; l < LANES; l = l + 1) begin
      if (u_dut.u_deliver.ctx_valid_reg[l] && u_dut.u_deliver.ctx_job_reg[l][JOB_W-1] == 1'b0) queue_held = 1'b1;
    end
  end

  // Cycles since the abort
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n || !aborted) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
  end

  // Progress
  always @(*) begin
    if (reset_seen && aborted && since >= ABORT_BOUND - 1) assert (!queue_held);
  end

  // Pick rule. A lane of queue 0 after its abort is selected ahead of the
  // other lanes, and an item of it in delivery issues at once.
  wire [LANES-1:0] lane_abort = u_dut.u_window.lane_abort_reg;
  wire abort_offered = |(u_dut.u_window.lane_offer & lane_abort);
  wire abort_held = |(u_dut.u_deliver.ctx_valid_reg[LANES-1:0] & lane_abort);
  wire issue_go = u_dut.u_deliver.issue_fire || u_dut.u_deliver.bypass_fire;
  wire [`LG_LANE_W:0] issue_lane = u_dut.u_deliver.issue_lane;

  always @(*) begin
    if (reset_seen && rst_n && abort_offered) assert (u_dut.u_window.sel_fire && lane_abort[u_dut.u_window.lane_pick]);
    if (reset_seen && rst_n && abort_held) assert (issue_go && !issue_lane[`LG_LANE_W] && lane_abort[issue_lane[`LG_LANE_W-1:0]]);
  end

  // Reachability
  always @(*) begin
    if (reset_seen) begin
      cover (aborted && since == 8'd8 && queue_held && assemble_q_busy[1]);
    end
  end

endmodule
