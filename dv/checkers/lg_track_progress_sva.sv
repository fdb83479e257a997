`include "lg_defines.vh"

// Progress bounds of lg_track, in cycles. Both start at zero, which turns
// the checks off, until a test sets them, because they hold only while
// lg_fetch and lg_assemble are always ready and the memory lands every fetch
// within a fixed latency.
package lg_track_progress_pkg;
  int walk_bound;
  int abort_bound;
  int walk_worst;
  int abort_worst;
endpackage

// Concurrent forms of the progress bounds of the small lg_track proof. A
// waiter is walked within walk_bound cycles of its lookup. Once a queue is
// aborted, it holds no tracker resource (a busy flag or an unwalked waiter)
// abort_bound cycles after the abort or after its last lookup taken since.
module lg_track_progress_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort_valid,
    input logic [`LG_NUM_QUEUES-1:0] abort_mask,
    input logic [`LG_NUM_QUEUES-1:0] abort_active,
    input logic [`LG_NUM_QUEUES-1:0] track_q_busy,
    input logic                      lk_valid,
    input logic                      lk_ready,
    input logic [   `LG_QUEUE_W-1:0] lk_queue,
    input logic [  `LG_WAITER_W-1:0] lk_waiter,
    input logic                      ul_valid,
    input logic                      ul_ready,
    input logic [   `LG_QUEUE_W-1:0] ul_queue,
    input logic [   `LG_USLOT_W-1:0] ul_slot,
    input logic                      wk_valid,
    input logic                      wk_ready,
    input logic [  `LG_WAITER_W-1:0] wk_waiter
);

  import lg_track_progress_pkg::*;

  localparam int Waiters = 1 << `LG_WAITER_W;
  localparam int Queues = `LG_NUM_QUEUES;

  logic [Waiters-1:0] waiter_busy;
  logic [`LG_QUEUE_W-1:0] waiter_queue[Waiters];
  int waiter_age[Waiters];
  logic [Queues-1:0] aborting;
  int since[Queues];
  logic [Queues-1:0] queue_held;
  logic walk_late;
  logic abort_late;
  logic [`LG_WAITER_W-1:0] ul_waiter;

  assign ul_waiter = `LG_WAITER_W'(2 * `LG_NUM_LANES * `LG_WIN_SLOTS) + `LG_WAITER_W'(ul_slot);

  // Waiter ages
  always @(posedge clk) begin
    if (!rst_n) begin
      waiter_busy <= '0;
    end else begin
      for (int w = 0; w < Waiters; w++) begin
        if (waiter_busy[w]) waiter_age[w] <= waiter_age[w] + 1;
      end
      if (wk_valid && wk_ready) waiter_busy[wk_waiter] <= 1'b0;
      if (lk_valid && lk_ready) begin
        waiter_busy[lk_waiter]  <= 1'b1;
        waiter_queue[lk_waiter] <= lk_queue;
        waiter_age[lk_waiter]   <= 0;
      end
      if (ul_valid && ul_ready) begin
        waiter_busy[ul_waiter]  <= 1'b1;
        waiter_queue[ul_waiter] <= ul_queue;
        waiter_age[ul_waiter]   <= 0;
      end
    end
  end

  // Abort windows, restarted by a lookup of the queue taken after the abort
  always @(posedge clk) begin
    if (!rst_n) begin
      aborting <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (abort_valid && abort_mask[q]) begin
          aborting[q] <= 1'b1;
          since[q] <= 0;
        end else if (!abort_active[q]) begin
          aborting[q] <= 1'b0;
        end else if ((lk_valid && lk_ready && int'(lk_queue) == q) || (ul_valid && ul_ready && int'(ul_queue) == q)) begin
          since[q] <= 0;
        end else begin
          since[q] <= since[q] + 1;
        end
      end
    end
  end

  always_comb begin
    queue_held = track_q_busy;
    walk_late  = 1'b0;
    for (int w = 0; w < Waiters; w++) begin
      if (waiter_busy[w]) begin
        queue_held[waiter_queue[w]] = 1'b1;
        if (walk_bound > 0 && waiter_age[w] >= walk_bound) walk_late = 1'b1;
      end
    end
    abort_late = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      if (abort_bound > 0 && aborting[q] && since[q] >= abort_bound && queue_held[q]) abort_late = 1'b1;
    end
  end

  // Worst cases seen, for the test's report
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < Waiters; w++) begin
        if (waiter_busy[w] && waiter_age[w] + 1 > walk_worst) walk_worst = waiter_age[w] + 1;
      end
      for (int q = 0; q < Queues; q++) begin
        if (aborting[q] && queue_held[q] && since[q] + 1 > abort_worst) abort_worst = since[q] + 1;
      end
    end
  end

  a_track_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_late);

  a_track_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_late);

endmodule

bind lg_track lg_track_progress_sva u_track_progress_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort_valid (abort_valid),
    .abort_mask  (abort_mask),
    .abort_active(abort_active),
    .track_q_busy(track_q_busy),
    .lk_valid    (lk_valid),
    .lk_ready    (lk_ready),
    .lk_queue    (lk_job[`LG_JOB_W-1:1]),
    .lk_waiter   ({1'b0, lk_lane, lk_bank, lk_slot}),
    .ul_valid    (ul_valid),
    .ul_ready    (ul_ready),
    .ul_queue    (ul_job[`LG_JOB_W-1:1]),
    .ul_slot     (ul_slot),
    .wk_valid    (wk_valid),
    .wk_ready    (wk_ready),
    .wk_waiter   (wk_waiter)
);
