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
  localparam int AgeW = $clog2(Bound + 1) + 1;

  logic [   Slots-1:0] slot_held;
  logic [    AgeW-1:0] slot_age     [   Slots];
  logic [Contexts-1:0] context_held;
  logic [    AgeW-1:0] context_age  [Contexts];
  logic [  Queues-1:0] queue_held;
  logic [    AgeW-1:0] queue_age    [  Queues];

  // Slots caught by an abort, from the abort until their end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_held <= '0;
      for (int s = 0; s < Slots; s++) slot_age[s] <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (!slot_busy[s]) begin
          slot_held[s] <= 1'b0;
          slot_age[s]  <= '0;
        end else if (slot_held[s]) begin
          if (slot_age[s] <= AgeW'(Bound)) slot_age[s] <= slot_age[s] + 1'b1;
        end else if (abort_valid && abort_mask[slot_job[s][JobW-1:1]]) begin
          slot_held[s] <= 1'b1;
          slot_age[s]  <= '0;
        end
      end
    end
  end

  // Contexts caught by an abort, from the abort until their completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_held <= '0;
      for (int c = 0; c < Contexts; c++) context_age[c] <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (!context_active[c]) begin
          context_held[c] <= 1'b0;
          context_age[c]  <= '0;
        end else if (context_held[c]) begin
          if (context_age[c] <= AgeW'(Bound)) context_age[c] <= context_age[c] + 1'b1;
        end else if (abort_valid && abort_mask[context_job[c][JobW-1:1]]) begin
          context_held[c] <= 1'b1;
          context_age[c]  <= '0;
        end
      end
    end
  end

  // Aborted queues, from the abort until the unit first drops them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_held <= '0;
      for (int q = 0; q < Queues; q++) queue_age[q] <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (queue_held[q] && !update_q_busy[q]) begin
          queue_held[q] <= 1'b0;
          queue_age[q]  <= '0;
        end else if (queue_held[q]) begin
          if (queue_age[q] <= AgeW'(Bound)) queue_age[q] <= queue_age[q] + 1'b1;
        end else if (abort_valid && abort_mask[q] && update_q_busy[q]) begin
          queue_held[q] <= 1'b1;
          queue_age[q]  <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_update_abort_slot :
    assert property (@(posedge clk) disable iff (!rst_n) slot_held[s] |-> slot_age[s] < AgeW'(Bound))
    else $error("update slot %0d still holds aborted work %0d cycles after the abort", s, Bound);
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    a_update_abort_context :
    assert property (@(posedge clk) disable iff (!rst_n) context_held[c] |-> context_age[c] < AgeW'(Bound))
    else
      $error("update context %0d still holds an aborted job %0d cycles after the abort", c, Bound);
  end

  for (genvar q = 0; q < Queues; q++) begin : g_queue
    a_update_abort_queue :
    assert property (@(posedge clk) disable iff (!rst_n) queue_held[q] |-> queue_age[q] < AgeW'(Bound))
    else $error("update_q_busy[%0d] still set %0d cycles after the abort of its queue", q, Bound);
  end

endmodule
