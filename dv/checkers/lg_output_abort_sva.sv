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
  localparam int AgeW = $clog2(Bound + 1) + 1;

  logic [Queues-1:0] queue_held;
  logic [  AgeW-1:0] queue_age  [Queues];
  logic [ Lanes-1:0] lane_held;
  logic [  AgeW-1:0] lane_age   [ Lanes];

  // Queues from the abort until output_q_busy first shows them free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_held <= '0;
      for (int q = 0; q < Queues; q++) queue_age[q] <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (!output_q_busy[q]) begin
          queue_held[q] <= 1'b0;
          queue_age[q]  <= '0;
        end else if (queue_held[q]) begin
          if (queue_age[q] <= AgeW'(Bound)) queue_age[q] <= queue_age[q] + 1'b1;
        end else if (abort_valid && abort_mask[q]) begin
          queue_held[q] <= 1'b1;
          queue_age[q]  <= '0;
        end
      end
    end
  end

  // Lanes caught by an abort, from the abort until their free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_held <= '0;
      for (int l = 0; l < Lanes; l++) lane_age[l] <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (free_valid && free_lane == l[`LG_LANE_W-1:0]) begin
          lane_held[l] <= 1'b0;
          lane_age[l]  <= '0;
        end else if (lane_held[l]) begin
          if (lane_age[l] <= AgeW'(Bound)) lane_age[l] <= lane_age[l] + 1'b1;
        end else if (abort_valid && lane_busy[l] && abort_mask[lane_job[l][JobW-1:1]]) begin
          lane_held[l] <= 1'b1;
          lane_age[l]  <= '0;
        end
      end
    end
  end

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    a_output_abort_queue_free :
    assert property (@(posedge clk) disable iff (!rst_n) queue_held[q] |-> queue_age[q] < AgeW'(Bound))
    else $error("lg_output still shows aborted queue %0d busy %0d cycles after the abort", q, Bound);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_output_abort_lane_free :
    assert property (@(posedge clk) disable iff (!rst_n) lane_held[l] |-> lane_age[l] < AgeW'(Bound))
    else $error("lg_output lane %0d still holds an aborted bag %0d cycles after the abort", l, Bound);
  end

endmodule
