`include "lg_defines.vh"

// Concurrent forms of the lg_track proof properties. Every lookup is
// followed, including update lookups. The proof holds aborts off, so here a
// waiter whose queue aborts is no longer checked, because its entry may be
// walked without a fetch.
module lg_track_formal_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort_valid,
    input logic [`LG_NUM_QUEUES-1:0] abort_mask,
    input logic                    lk_valid,
    input logic                    lk_ready,
    input logic [ `LG_QUEUE_W-1:0] lk_queue,
    input logic [  `LG_LANE_W-1:0] lk_lane,
    input logic                    lk_bank,
    input logic [   `LG_WIN_W-1:0] lk_slot,
    input logic [ `LG_TABLE_W-1:0] lk_table,
    input logic                    lk_gen_slot,
    input logic [   `LG_ROW_W-1:0] lk_row,
    input logic                    ul_valid,
    input logic                    ul_ready,
    input logic [ `LG_USLOT_W-1:0] ul_slot,
    input logic [ `LG_QUEUE_W-1:0] ul_queue,
    input logic [ `LG_TABLE_W-1:0] ul_table,
    input logic                    ul_gen_slot,
    input logic [   `LG_ROW_W-1:0] ul_row,
    input logic                    rq_valid,
    input logic                    rq_ready,
    input logic [ `LG_ENTRY_W-1:0] rq_entry,
    input logic [ `LG_TABLE_W-1:0] rq_table,
    input logic                    rq_gen_slot,
    input logic [   `LG_ROW_W-1:0] rq_row,
    input logic [ `LG_CHUNK_W-1:0] rq_chunk,
    input logic                    ld_valid,
    input logic                    ld_ready,
    input logic [ `LG_ENTRY_W-1:0] ld_entry,
    input logic                    ld_error,
    input logic                    wk_valid,
    input logic                    wk_ready,
    input logic [`LG_WAITER_W-1:0] wk_waiter,
    input logic [ `LG_ENTRY_W-1:0] wk_entry,
    input logic [ `LG_CHUNK_W-1:0] wk_chunk,
    input logic                    wk_error,
    input logic                    alloc_valid,
    input logic [ `LG_ENTRY_W-1:0] alloc_entry,
    input logic [`LG_NUM_ENTRIES-1:0] e_live,
    input logic [`LG_NUM_ENTRIES-1:0] e_open,
    input logic [`LG_NUM_ENTRIES-1:0] e_failed,
    input logic [`LG_NUM_ENTRIES-1:0] e_orphan,
    input logic [`LG_NUM_ENTRIES-1:0] e_hashed,
    input logic [`LG_NUM_ENTRIES-1:0] e_nomerge,
    input logic [`LG_NUM_ENTRIES-1:0] e_fetching,
    input logic                    alloc_wait,
    input logic                    alloc_hashed,
    input logic                    alloc_update,
    input logic [   `LG_KEY_W-1:0] alloc_key,
    input logic [ `LG_CHUNK_W-1:0] ring_head,
    input logic                    commit,
    input logic [ `LG_ENTRY_W-1:0] link_entry,
    input logic [`LG_WAITER_W-1:0] link_waiter,
    input logic                    free_valid,
    input logic [ `LG_ENTRY_W-1:0] free_entry,
    input logic                    dd_valid,
    input logic [ `LG_ENTRY_W-1:0] dd_entry
);

  localparam int N = `LG_NUM_ENTRIES;
  localparam int Waiters = 1 << `LG_WAITER_W;
  localparam logic [`LG_CHUNK_W-1:0] MergeReach = `LG_CHUNK_W'(`LG_NUM_CHUNKS / 2);

  logic [`LG_KEY_W-1:0] fetch_key[N];
  logic [`LG_CHUNK_W-1:0] fetch_chunk[N];
  logic [N-1:0] fetch_open;
  logic [N-1:0] landed;
  logic [N-1:0] land_error;
  logic [`LG_KEY_W-1:0] waiter_key[Waiters];
  logic [Waiters-1:0] waiter_busy;
  logic [Waiters-1:0] waiter_aborted;
  logic [`LG_QUEUE_W-1:0] waiter_queue[Waiters];
  logic checked;
  logic lk_take;
  logic ul_take;
  logic wk_take;
  logic [`LG_WAITER_W-1:0] lk_waiter;
  logic [`LG_WAITER_W-1:0] ul_waiter;

  assign lk_take   = lk_valid && lk_ready;
  assign ul_take   = ul_valid && ul_ready;
  assign wk_take   = wk_valid && wk_ready;
  assign lk_waiter = {1'b0, lk_lane, lk_bank, lk_slot};
  assign ul_waiter = `LG_WAITER_W'(2 * `LG_NUM_LANES * `LG_WIN_SLOTS) + `LG_WAITER_W'(ul_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_open <= '0;
      landed <= '0;
      waiter_busy <= '0;
      waiter_aborted <= '0;
    end else begin
      if (abort_valid) begin
        for (int w = 0; w < Waiters; w++) begin
          if (waiter_busy[w] && abort_mask[waiter_queue[w]]) waiter_aborted[w] <= 1'b1;
        end
      end
      if (rq_valid && rq_ready) begin
        fetch_open[rq_entry] <= 1'b1;
        landed[rq_entry] <= 1'b0;
        fetch_key[rq_entry] <= {rq_table, rq_gen_slot, rq_row};
        fetch_chunk[rq_entry] <= rq_chunk;
      end
      if (ld_valid && ld_ready) begin
        fetch_open[ld_entry] <= 1'b0;
        landed[ld_entry] <= 1'b1;
        land_error[ld_entry] <= ld_error;
      end
      if (wk_take) waiter_busy[wk_waiter] <= 1'b0;
      if (lk_take) begin
        waiter_busy[lk_waiter] <= 1'b1;
        waiter_aborted[lk_waiter] <= 1'b0;
        waiter_queue[lk_waiter] <= lk_queue;
        waiter_key[lk_waiter] <= {lk_table, lk_gen_slot, lk_row};
      end
      if (ul_take) begin
        waiter_busy[ul_waiter] <= 1'b1;
        waiter_aborted[ul_waiter] <= 1'b0;
        waiter_queue[ul_waiter] <= ul_queue;
        waiter_key[ul_waiter] <= {ul_table, ul_gen_slot, ul_row};
      end
    end
  end

  assign checked = wk_take && !waiter_aborted[wk_waiter] && !(abort_valid && abort_mask[waiter_queue[wk_waiter]]);

  // Promises of lg_index, lg_update and lg_fetch
  m_track_slot_free :
  assume property (@(posedge clk) disable iff (!rst_n) lk_take |-> !waiter_busy[lk_waiter]);

  m_track_land :
  assume property (@(posedge clk) disable iff (!rst_n) ld_valid && ld_ready |-> fetch_open[ld_entry]);

  // Properties
  a_track_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid && rq_ready |-> !fetch_open[rq_entry]);

  a_track_walk_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> landed[wk_entry] && wk_chunk == fetch_chunk[wk_entry] && wk_error == land_error[wk_entry]);

  a_track_walk_once :
  assert property (@(posedge clk) disable iff (!rst_n) wk_take |-> waiter_busy[wk_waiter]);

  a_track_walk_key :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> fetch_key[wk_entry] == waiter_key[wk_waiter]);

  // Waiters and entries as the small lg_track proof follows them: the entry
  // each waiter was linked to, and per entry its key, first chunk, waiters
  // not yet walked and not yet delivered, and whether it has landed
  logic [Waiters-1:0] waiter_linked;
  logic [`LG_ENTRY_W-1:0] waiter_entry[Waiters];
  logic [`LG_KEY_W-1:0] entry_key[N];
  logic [`LG_CHUNK_W-1:0] entry_chunk[N];
  logic [N-1:0] entry_plain;
  logic [N-1:0] entry_landed;
  logic [10:0] entry_unwalked[N];
  logic [10:0] entry_pending[N];

  always @(posedge clk) begin
    if (!rst_n) begin
      waiter_linked <= '0;
      entry_landed <= '0;
      for (int e = 0; e < N; e++) begin
        entry_unwalked[e] <= '0;
        entry_pending[e] <= '0;
      end
    end else begin
      if (lk_take) waiter_linked[lk_waiter] <= 1'b0;
      if (ul_take) waiter_linked[ul_waiter] <= 1'b0;
      if (commit) begin
        waiter_linked[link_waiter] <= 1'b1;
        waiter_entry[link_waiter] <= link_entry;
      end
      if (alloc_valid) begin
        entry_key[alloc_entry] <= alloc_key;
        entry_chunk[alloc_entry] <= ring_head;
        entry_plain[alloc_entry] <= !alloc_wait;
        entry_landed[alloc_entry] <= 1'b0;
      end
      if (ld_valid && ld_ready) entry_landed[ld_entry] <= 1'b1;
      for (int e = 0; e < N; e++) begin
        entry_unwalked[e] <= entry_unwalked[e] + 11'(commit && int'(link_entry) == e) - 11'(wk_take && int'(wk_entry) == e);
        entry_pending[e] <= entry_pending[e] + 11'(commit && int'(link_entry) == e) - 11'(dd_valid && int'(dd_entry) == e);
      end
    end
  end

  // A linked waiter whose entry is no longer live has been lost
  logic waiter_lost;

  always_comb begin
    waiter_lost = 1'b0;
    for (int w = 0; w < Waiters; w++) begin
      if (waiter_busy[w] && waiter_linked[w] && !e_live[waiter_entry[w]]) waiter_lost = 1'b1;
    end
  end

  // A hashed gather allocation while another entry of its key has an open
  // fetch that could take the merge
  logic fetch_twice;

  always_comb begin
    fetch_twice = 1'b0;
    if (alloc_valid && alloc_hashed && !alloc_update) begin
      for (int e = 0; e < N; e++) begin
        if (e != int'(alloc_entry) && entry_plain[e] && e_live[e] && e_hashed[e] && e_open[e] && !e_nomerge[e]
            && e_fetching[e] && (ring_head - entry_chunk[e] < MergeReach) && entry_key[e] == alloc_key)
          fetch_twice = 1'b1;
      end
    end
  end

  a_track_walk_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      wk_take |-> waiter_linked[wk_waiter] && waiter_entry[wk_waiter] == wk_entry);

  a_track_waiter_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !waiter_lost);

  a_track_free_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> entry_unwalked[free_entry] == '0 && entry_pending[free_entry] == '0);

  a_track_free_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> !fetch_open[free_entry] && (entry_landed[free_entry] || !entry_plain[free_entry]));

  a_track_fetch_single :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_twice);

  // Entry invariants of the lg_track_entries proof
  logic [N-1:0] allocated;

  always @(posedge clk) begin
    if (!rst_n) allocated <= '0;
    else if (alloc_valid) allocated[alloc_entry] <= 1'b1;
  end

  a_track_open_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (e_open & ~(allocated & e_live)) == '0);

  a_track_open_not_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (e_open & (e_failed | e_orphan)) == '0);

endmodule

bind lg_track lg_track_formal_sva u_track_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort_valid(abort_valid),
    .abort_mask (abort_mask),
    .lk_valid   (lk_valid),
    .lk_ready   (lk_ready),
    .lk_queue   (lk_job[`LG_JOB_W-1:1]),
    .lk_lane    (lk_lane),
    .lk_bank    (lk_bank),
    .lk_slot    (lk_slot),
    .lk_table   (lk_table),
    .lk_gen_slot(lk_gen_slot),
    .lk_row     (lk_row),
    .ul_valid   (ul_valid),
    .ul_ready   (ul_ready),
    .ul_slot    (ul_slot),
    .ul_queue   (ul_job[`LG_JOB_W-1:1]),
    .ul_table   (ul_table),
    .ul_gen_slot(ul_gen_slot),
    .ul_row     (ul_row),
    .rq_valid   (rq_valid),
    .rq_ready   (rq_ready),
    .rq_entry   (rq_entry),
    .rq_table   (rq_table),
    .rq_gen_slot(rq_gen_slot),
    .rq_row     (rq_row),
    .rq_chunk   (rq_chunk),
    .ld_valid   (ld_valid),
    .ld_ready   (ld_ready),
    .ld_entry   (ld_entry),
    .ld_error   (ld_error),
    .wk_valid   (wk_valid),
    .wk_ready   (wk_ready),
    .wk_waiter  (wk_waiter),
    .wk_entry   (wk_entry),
    .wk_chunk   (wk_chunk),
    .wk_error   (wk_error),
    .alloc_valid(alloc_valid),
    .alloc_entry(alloc_entry),
    .e_live     (e_live),
    .e_open     (e_open),
    .e_failed   (e_failed),
    .e_orphan   (entry_orphan),
    .e_hashed   (e_hashed),
    .e_nomerge  (e_nomerge),
    .e_fetching (e_fetching),
    .alloc_wait (alloc_wait),
    .alloc_hashed(s3_hashed_reg),
    .alloc_update(s3_update_reg),
    .alloc_key  (s3_key_reg),
    .ring_head  (first_chunk),
    .commit     (commit),
    .link_entry (s3_target),
    .link_waiter(s3_waiter_reg),
    .free_valid (free_valid),
    .free_entry (free_entry),
    .dd_valid   (dd_valid),
    .dd_entry   (dd_entry)
);
