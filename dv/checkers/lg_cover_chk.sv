`include "lg_defines.vh"

// Cover points of the verification plan, read from the coverage data
module lg_cover_chk #(
    parameter int LANES = `LG_NUM_LANES
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       abort_valid,
    input logic [                 `LG_NUM_QUEUES-1:0] abort_mask,
    input logic [                 `LG_NUM_QUEUES-1:0] abort_active,
    input logic [                 `LG_NUM_QUEUES-1:0] output_q_busy,
    input logic [                          LANES-1:0] lane_busy,
    input logic [              LANES*`LG_QUEUE_W-1:0] lane_queue,
    input logic [                          LANES-1:0] lane_done,
    input logic [                          LANES-1:0] lane_ended,
    input logic [                          LANES-1:0] lane_stopped,
    input logic [                          LANES-1:0] lane_freed,
    input logic                                       track_commit,
    input logic                                       track_update,
    input logic                                       track_merge,
    input logic                                       track_hazard,
    input logic [                `LG_ENTRY_W-1:0]     track_target,
    input logic [            `LG_NUM_ENTRIES-1:0]     track_waiting,
    input logic [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0]   table_refcnt,
    input logic [                 `LG_NUM_TABLES-1:0] table_live,
    input logic                                       flip_valid,
    input logic [                    `LG_TABLE_W-1:0] flip_table,
    input logic                                       jctx_valid,
    input logic [                   `LG_JI_W-1:0]     jctx_info,
    input logic                                       axis_tvalid,
    input logic                                       axis_tready
);

  // Lane state of each lane at an abort of its queue
  logic [LANES-1:0] lane_hit;
  logic [LANES-1:0] lane_streaming;
  logic [LANES-1:0] lane_last_picked;
  logic [LANES-1:0] lane_ended_only;
  logic [LANES-1:0] lane_record_taken;
  logic [LANES-1:0] lane_stopped_only;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_hit[lane] = abort_valid && lane_busy[lane] &&
          abort_mask[lane_queue[lane*`LG_QUEUE_W+:`LG_QUEUE_W]];
    end
    lane_stopped_only = lane_hit & lane_stopped & ~lane_freed;
    lane_record_taken = lane_hit & lane_freed;
    lane_ended_only = lane_hit & lane_ended & ~lane_freed & ~lane_stopped;
    lane_last_picked = lane_hit & lane_done & ~lane_ended & ~lane_freed & ~lane_stopped;
    lane_streaming = lane_hit & ~lane_done & ~lane_ended & ~lane_freed & ~lane_stopped;
  end

  c_abort_lane_idle :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && (lane_busy != '1));
  c_abort_lane_streaming :
  cover property (@(posedge clk) disable iff (!rst_n) lane_streaming != '0);
  c_abort_lane_last_picked :
  cover property (@(posedge clk) disable iff (!rst_n) lane_last_picked != '0);
  c_abort_lane_ended :
  cover property (@(posedge clk) disable iff (!rst_n) lane_ended_only != '0);
  c_abort_lane_record_taken :
  cover property (@(posedge clk) disable iff (!rst_n) lane_record_taken != '0);
  c_abort_lane_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) lane_stopped_only != '0);

  // Gathers that meet a write hazard in T3
  c_gather_allocates_wait_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      track_commit && !track_update && !track_merge && track_hazard);
  c_gather_merges_wait_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      track_commit && !track_update && track_merge && track_waiting[track_target]);

  // Both generations of a table referenced while lookups run
  logic both_slots_busy;
  logic old_slot_busy_at_flip;

  always_comb begin
    both_slots_busy = 1'b0;
    for (int table_index = 0; table_index < `LG_NUM_TABLES; table_index++) begin
      if ((table_refcnt[(2*table_index)*`LG_REFCNT_W+:`LG_REFCNT_W] != '0) &&
          (table_refcnt[(2*table_index+1)*`LG_REFCNT_W+:`LG_REFCNT_W] != '0))
        both_slots_busy = 1'b1;
    end
    old_slot_busy_at_flip = flip_valid &&
        (table_refcnt[(2*flip_table+table_live[flip_table])*`LG_REFCNT_W+:`LG_REFCNT_W] != '0);
  end

  c_two_generations_under_load :
  cover property (@(posedge clk) disable iff (!rst_n) both_slots_busy && track_commit);
  c_activate_with_old_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) old_slot_busy_at_flip);

  // Gather jobs as they are admitted: bounds mode, row format and pool mode
  logic [              2:0] admitted_oob;
  logic [              5:0] admitted_format_pool [4];

  always_comb begin
    logic [1:0] oob;
    logic [1:0] pool;
    logic [`LG_FMT_W-1:0] format;
    admitted_oob = '0;
    for (int p = 0; p < 4; p++) admitted_format_pool[p] = '0;
    oob = jctx_info[`LG_JI_OOB+:2];
    pool = jctx_info[`LG_JI_POOL+:2];
    format = jctx_info[`LG_JI_TBL_FMT+:`LG_FMT_W];
    if (jctx_valid && jctx_info[`LG_JI_OP] == `LG_OP_GATHER) begin
      if (oob < 2'd3) admitted_oob[oob] = 1'b1;
      if (format < 3'd6) admitted_format_pool[pool][format] = 1'b1;
    end
  end

  c_oob_error :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_oob[`LG_OOB_ERROR]);
  c_oob_skip :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_oob[`LG_OOB_SKIP]);
  c_oob_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_oob[`LG_OOB_CLAMP]);

  // Each row format with each pool mode. Written out, because Verilator merges the
  // cover points of a generate loop into one.
  c_fp32_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_FP32]);
  c_fp32_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_FP32]);
  c_fp32_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_FP32]);
  c_fp32_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_FP32]);
  c_bf16_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_BF16]);
  c_bf16_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_BF16]);
  c_bf16_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_BF16]);
  c_bf16_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_BF16]);
  c_fp16_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_FP16]);
  c_fp16_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_FP16]);
  c_fp16_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_FP16]);
  c_fp16_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_FP16]);
  c_fp8_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_FP8]);
  c_fp8_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_FP8]);
  c_fp8_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_FP8]);
  c_fp8_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_FP8]);
  c_int8_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_INT8]);
  c_int8_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_INT8]);
  c_int8_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_INT8]);
  c_int8_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_INT8]);
  c_int4_sum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_SUM][`LG_FMT_INT4]);
  c_int4_mean :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MEAN][`LG_FMT_INT4]);
  c_int4_wsum :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_WSUM][`LG_FMT_INT4]);
  c_int4_max :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_format_pool[`LG_POOL_MAX][`LG_FMT_INT4]);

  // Stream sink stalled while an abort runs
  c_abort_meets_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && axis_tvalid && !axis_tready);
  c_stream_stall_holds_aborting_queue :
  cover property (@(posedge clk) disable iff (!rst_n)
      ((abort_active & output_q_busy) != '0) && axis_tvalid && !axis_tready);

endmodule
