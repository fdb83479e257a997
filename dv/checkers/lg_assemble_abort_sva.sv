`include "lg_defines.vh"

// Abort progress of lg_assemble: a queue aborted while it holds window lanes
// or delivery contexts lets go of all of them within Bound cycles, and its
// lanes go first at the window's selection and at the delivery issue
module lg_assemble_abort_sva #(
    parameter int Bound = 1000,
    parameter int JobW  = `LG_JOB_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort_valid,
    input logic [`LG_NUM_QUEUES-1:0] abort_mask,
    input logic [`LG_NUM_QUEUES-1:0] assemble_q_busy,
    input logic [   `LG_NUM_LANES:0] ctx_valid,
    input logic [          JobW-1:0] ctx_job         [`LG_NUM_LANES+1],
    input logic [ `LG_NUM_LANES-1:0] lane_abort,
    input logic [ `LG_NUM_LANES-1:0] lane_offer,
    input logic                      sel_fire,
    input logic [    `LG_LANE_W-1:0] sel_lane,
    input logic                      update_pick,
    input logic                      issue_go,
    input logic [      `LG_LANE_W:0] issue_lane,
    input logic                      dl_valid,
    input logic                      dl_ready,
    input logic                      dl_update,
    input logic [    `LG_LANE_W-1:0] dl_lane
);

  localparam int Queues = `LG_NUM_QUEUES;

  // Queues with work in a window lane or a lane's delivery context. The last
  // context carries update rows and belongs to lg_update's own abort.
  logic [Queues-1:0] queue_busy;
  logic [Queues-1:0] late;

  always_comb begin
    queue_busy = assemble_q_busy;
    for (int l = 0; l < `LG_NUM_LANES; l++) begin
      if (ctx_valid[l]) queue_busy[ctx_job[l][JobW-1:1]] = 1'b1;
    end
  end

  // Queues caught by an abort, from the abort until nothing of them is left
  lg_abort_hold #(
      .Count(Queues),
      .Bound(Bound)
  ) u_queue_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(abort_valid ? abort_mask : '0),
      .free (~queue_busy),
      .late (late)
  );

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    a_assemble_abort_freed :
    assert property (@(posedge clk) disable iff (!rst_n) !late[q])
    else $error("lg_assemble still holds work of aborted queue %0d %0d cycles after its abort", q, Bound);
  end

  // Pick rule. A lane of an aborted queue with a candidate and a free
  // context is selected ahead of running lanes and update rows, and one with
  // an item in its context issues in that cycle, ahead of every other
  // context, whether or not the output register moves.
  wire abort_offered = |(lane_offer & lane_abort);
  wire abort_held = |(ctx_valid[`LG_NUM_LANES-1:0] & lane_abort);

  a_select_abort_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_offered |-> sel_fire && !update_pick && lane_abort[sel_lane])
  else $error("window selection passed over a lane of an aborted queue");

  a_issue_abort_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_held |-> issue_go && !issue_lane[`LG_LANE_W] && lane_abort[issue_lane[`LG_LANE_W-1:0]])
  else $error("delivery issue passed over a lane of an aborted queue");

  // Nothing of a lane leaves on dl_* once its queue's abort has reached it
  logic [`LG_NUM_LANES-1:0] lane_abort_seen;
  logic                     dl_held;

  always_ff @(posedge clk) begin
    lane_abort_seen <= lane_abort;
    dl_held         <= dl_valid && !dl_ready;
  end

  a_abort_no_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_valid && !dl_held && !dl_update |-> !lane_abort_seen[dl_lane])
  else $error("lane %0d sent an item on dl_* after its abort", dl_lane);

endmodule
