`include "lg_defines.vh"

// Abort progress of lg_assemble: a queue aborted while it holds window lanes
// or delivery contexts lets go of all of them within Bound cycles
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
    input logic [          JobW-1:0] ctx_job          [`LG_NUM_LANES+1]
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

endmodule
