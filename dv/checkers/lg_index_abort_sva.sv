`include "lg_defines.vh"

// Abort progress of lg_index: a staging entry or bag lane that holds work of
// an aborted queue lets it go within Bound cycles of the abort
module lg_index_abort_sva #(
    parameter int Bound      = 1000,
    parameter int NumEntries = 16,
    parameter int EntryW     = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      abort_valid,
    input logic [                 `LG_NUM_QUEUES-1:0] abort_mask,
    input logic                                      grant,
    input logic [                          EntryW-1:0] grant_entry,
    input logic [                     `LG_QUEUE_W-1:0] grant_queue,
    input logic [                      NumEntries-1:0] entry_valid,
    input logic [          NumEntries*`LG_QUEUE_W-1:0] entry_queue,
    input logic [                  `LG_NUM_LANES-1:0] lane_busy,
    input logic [`LG_NUM_LANES*`LG_QUEUE_W-1:0] lane_queue,
    input logic [                  `LG_NUM_LANES-1:0] lane_stopped,
    input logic [                  `LG_NUM_LANES-1:0] lane_freed,
    input logic [                  `LG_NUM_LANES-1:0] lane_pending,
    input logic [                `LG_NUM_LANES*3-1:0] lane_inflight,
    input logic [                 `LG_NUM_QUEUES-1:0] index_q_busy
);

  localparam int Lanes = `LG_NUM_LANES;

  logic [NumEntries-1:0] entry_catch;
  logic [NumEntries-1:0] entry_free;
  logic [NumEntries-1:0] entry_late;
  logic [     Lanes-1:0] lane_catch;
  logic [     Lanes-1:0] lane_late;

  // Entries caught by an abort, from the abort until they leave. A bag
  // granted in the abort cycle is caught too, because the stage marks it dead.
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      automatic logic granted_dead = abort_valid && grant && grant_entry == EntryW'(e) &&
          abort_mask[grant_queue];
      entry_free[e]  = !entry_valid[e] && !granted_dead;
      entry_catch[e] = granted_dead || abort_valid && abort_mask[entry_queue[e*`LG_QUEUE_W+:`LG_QUEUE_W]];
    end
  end

  lg_abort_hold #(
      .Count(NumEntries),
      .Bound(Bound)
  ) u_entry_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(entry_catch),
      .free (entry_free),
      .late (entry_late)
  );

  // A lane holds nothing of its queue once it is stopped and freed with no
  // read out and no item in the issue pipeline. It may still wait for the
  // bank it returns to, which can take as long as other queues' traffic.
  logic [         Lanes-1:0] lane_quiet;
  logic [`LG_NUM_QUEUES-1:0] expect_busy;
  always_comb begin
    expect_busy = '0;
    for (int e = 0; e < NumEntries; e++) begin
      if (entry_valid[e]) expect_busy[entry_queue[e*`LG_QUEUE_W+:`LG_QUEUE_W]] = 1'b1;
    end
    for (int l = 0; l < Lanes; l++) begin
      lane_quiet[l] = lane_busy[l] && lane_stopped[l] && lane_freed[l] && !lane_pending[l] &&
          lane_inflight[l*3+:3] == 3'd0;
      if (lane_busy[l] && !lane_quiet[l]) expect_busy[lane_queue[l*`LG_QUEUE_W+:`LG_QUEUE_W]] = 1'b1;
    end
  end

  a_index_q_busy_exact :
  assert property (@(posedge clk) disable iff (!rst_n) index_q_busy == expect_busy)
  else $error("index_q_busy %h, staged bags and lanes that hold work give %h", index_q_busy, expect_busy);

  // Lanes caught by an abort, from the abort until they hold nothing
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_catch[l] = abort_valid && abort_mask[lane_queue[l*`LG_QUEUE_W+:`LG_QUEUE_W]];
    end
  end

  lg_abort_hold #(
      .Count(Lanes),
      .Bound(Bound)
  ) u_lane_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(lane_catch),
      .free (~lane_busy | lane_quiet),
      .late (lane_late)
  );

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    a_index_abort_entry_freed :
    assert property (@(posedge clk) disable iff (!rst_n) !entry_late[e])
    else $error("lg_index staging entry %0d still holds an aborted bag %0d cycles after the abort", e, Bound);
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_index_abort_lane_freed :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_late[l])
    else $error("lg_index lane %0d still holds an aborted bag %0d cycles after the abort", l, Bound);

    // A stopped lane has nothing left in the issue pipeline from the second
    // cycle on, whatever the tracker does
    a_index_stop_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_stopped[l] && $past(lane_stopped[l]) |-> lane_inflight[l*3+:3] == 3'd0)
    else $error("lg_index lane %0d still has items in the issue pipeline after its stop", l);

    // A quiet lane starts no read and issues no item before its release
    a_index_quiet_stays :
    assert property (@(posedge clk) disable iff (!rst_n) lane_quiet[l] |=> lane_quiet[l] || !lane_busy[l])
    else $error("lg_index lane %0d took work again after it went quiet", l);
  end

endmodule

bind lg_index lg_index_abort_sva #(
    .NumEntries(NUM_ENTRIES),
    .EntryW    (ENTRY_W)
) u_abort_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort_valid(abort_valid),
    .abort_mask (abort_mask),
    .grant      (u_stage.alloc),
    .grant_entry(u_stage.free_entry),
    .grant_queue(u_stage.bag_queue),
    .entry_valid(u_stage.valid_reg),
    .entry_queue(ent_req_queue),
    .lane_busy  (lane_busy),
    .lane_queue (lane_queue),
    .lane_stopped({g_lane[7].u_lane.stopped_reg, g_lane[6].u_lane.stopped_reg, g_lane[5].u_lane.stopped_reg,
                   g_lane[4].u_lane.stopped_reg, g_lane[3].u_lane.stopped_reg, g_lane[2].u_lane.stopped_reg,
                   g_lane[1].u_lane.stopped_reg, g_lane[0].u_lane.stopped_reg}),
    .lane_freed({g_lane[7].u_lane.freed_reg, g_lane[6].u_lane.freed_reg, g_lane[5].u_lane.freed_reg,
                 g_lane[4].u_lane.freed_reg, g_lane[3].u_lane.freed_reg, g_lane[2].u_lane.freed_reg,
                 g_lane[1].u_lane.freed_reg, g_lane[0].u_lane.freed_reg}),
    .lane_pending({g_lane[7].u_lane.pending, g_lane[6].u_lane.pending, g_lane[5].u_lane.pending,
                   g_lane[4].u_lane.pending, g_lane[3].u_lane.pending, g_lane[2].u_lane.pending,
                   g_lane[1].u_lane.pending, g_lane[0].u_lane.pending}),
    .lane_inflight({g_lane[7].u_lane.inflight_reg, g_lane[6].u_lane.inflight_reg, g_lane[5].u_lane.inflight_reg,
                    g_lane[4].u_lane.inflight_reg, g_lane[3].u_lane.inflight_reg, g_lane[2].u_lane.inflight_reg,
                    g_lane[1].u_lane.inflight_reg, g_lane[0].u_lane.inflight_reg}),
    .index_q_busy(index_q_busy)
);
