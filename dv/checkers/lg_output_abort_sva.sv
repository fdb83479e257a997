`include "lg_defines.vh"

// Abort progress of lg_output: an aborted queue leaves output_q_busy, and
// every lane that held a bag of it is freed, within Bound cycles of the abort
module lg_output_abort_sva #(
    parameter int Bound = 1000,
    parameter int JobW  = `LG_JOB_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort_valid,
    input logic [`LG_NUM_QUEUES-1:0] abort_mask,
    input logic [`LG_NUM_QUEUES-1:0] output_q_busy,
    input logic [ `LG_NUM_LANES-1:0] lane_busy,
    input logic [          JobW-1:0] lane_job     [`LG_NUM_LANES],
    input logic                      free_valid,
    input logic [    `LG_LANE_W-1:0] free_lane
);

  localparam int Queues = `LG_NUM_QUEUES;
  localparam int Lanes = `LG_NUM_LANES;

  logic [Queues-1:0] queue_late;
  logic [ Lanes-1:0] lane_catch;
  logic [ Lanes-1:0] lane_free;
  logic [ Lanes-1:0] lane_late;

  // Queues from the abort until output_q_busy first shows them free
  lg_abort_hold #(
      .Count(Queues),
      .Bound(Bound)
  ) u_queue_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(abort_valid ? abort_mask : '0),
      .free (~output_q_busy),
      .late (queue_late)
  );

  // Lanes caught by an abort, from the abort until their free
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_free[l]  = free_valid && free_lane == l[`LG_LANE_W-1:0];
      lane_catch[l] = abort_valid && lane_busy[l] && abort_mask[lane_job[l][JobW-1:1]];
    end
  end

  lg_abort_hold #(
      .Count(Lanes),
      .Bound(Bound)
  ) u_lane_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(lane_catch),
      .free (lane_free),
      .late (lane_late)
  );

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    a_output_abort_queue_free :
    assert property (@(posedge clk) disable iff (!rst_n) !queue_late[q])
    else $error("lg_output still shows aborted queue %0d busy %0d cycles after the abort", q, Bound);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_output_abort_lane_free :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_late[l])
    else $error("lg_output lane %0d still holds an aborted bag %0d cycles after the abort", l, Bound);
  end

endmodule
