`include "lg_defines.vh"

// Abort progress of the update unit: the slots, contexts and queue-busy flag
// of an aborted queue are free within Bound cycles of the abort
module lg_update_abort_sva #(
    parameter int JobW  = `LG_JOB_W,
    parameter int Bound = 1000
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort_valid,
    input logic [`LG_NUM_QUEUES-1:0] abort_mask,
    input logic [`LG_NUM_USLOTS-1:0] slot_busy,
    input logic [          JobW-1:0] slot_job      [`LG_NUM_USLOTS],
    input logic [               3:0] context_active,
    input logic [          JobW-1:0] context_job   [             4],
    input logic [`LG_NUM_QUEUES-1:0] update_q_busy
);

  localparam int Slots = `LG_NUM_USLOTS;
  localparam int Contexts = 4;
  localparam int Queues = `LG_NUM_QUEUES;

  logic [   Slots-1:0] slot_catch;
  logic [   Slots-1:0] slot_late;
  logic [Contexts-1:0] context_catch;
  logic [Contexts-1:0] context_late;
  logic [  Queues-1:0] queue_late;

  always_comb begin
    for (int s = 0; s < Slots; s++) slot_catch[s] = abort_valid && abort_mask[slot_job[s][JobW-1:1]];
    for (int c = 0; c < Contexts; c++) begin
      context_catch[c] = abort_valid && abort_mask[context_job[c][JobW-1:1]];
    end
  end

  // Slots caught by an abort, from the abort until their end
  lg_abort_hold #(
      .Count(Slots),
      .Bound(Bound)
  ) u_slot_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(slot_catch),
      .free (~slot_busy),
      .late (slot_late)
  );

  // Contexts caught by an abort, from the abort until their completion
  lg_abort_hold #(
      .Count(Contexts),
      .Bound(Bound)
  ) u_context_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(context_catch),
      .free (~context_active),
      .late (context_late)
  );

  // Aborted queues, from the abort until the unit first drops them
  lg_abort_hold #(
      .Count(Queues),
      .Bound(Bound)
  ) u_queue_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(abort_valid ? abort_mask & update_q_busy : '0),
      .free (~update_q_busy),
      .late (queue_late)
  );

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_update_abort_slot :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_late[s])
    else $error("update slot %0d still holds aborted work %0d cycles after the abort", s, Bound);
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    a_update_abort_context :
    assert property (@(posedge clk) disable iff (!rst_n) !context_late[c])
    else
      $error("update context %0d still holds an aborted job %0d cycles after the abort", c, Bound);
  end

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    a_update_abort_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !queue_late[q])
    else $error("update_q_busy[%0d] still set %0d cycles after the abort of its queue", q, Bound);
  end

endmodule
