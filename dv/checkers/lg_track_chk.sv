`include "lg_defines.vh"

// Hazard order and free rules of the tracker's T3 commit
module lg_track_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                commit,
    input logic                                t3_update,
    input logic                                t3_merge,
    input logic                                t3_direct,
    input logic [               `LG_KEY_W-1:0] t3_key,
    input logic [             `LG_ENTRY_W-1:0] t3_target,
    input logic [             `LG_ENTRY_W-1:0] t3_way_entry,
    input logic                                t3_valid,
    input logic [             `LG_QUEUE_W-1:0] t3_queue,
    input logic [          `LG_NUM_QUEUES-1:0] abort_active,
    input logic [          `LG_NUM_USLOTS-1:0] haz_valid,
    input logic [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    input logic                                haz_release_valid,
    input logic [             `LG_USLOT_W-1:0] haz_release_slot,
    input logic [         `LG_NUM_ENTRIES-1:0] waiting,
    input logic [         `LG_NUM_ENTRIES-1:0] landed,
    input logic [         `LG_NUM_ENTRIES-1:0] orphan,
    input logic [      `LG_NUM_ENTRIES*10-1:0] count,
    input logic                                free_valid,
    input logic [             `LG_ENTRY_W-1:0] free_entry,
    input logic                                alloc_valid,
    input logic                                inv_valid,
    input logic [             `LG_TABLE_W-1:0] inv_table,
    input logic [                         1:0] inv_slot_mask,
    input logic [         `LG_NUM_ENTRIES-1:0] live,
    input logic [         `LG_NUM_ENTRIES-1:0] nomerge,
    input logic [         `LG_NUM_ENTRIES-1:0] nofill,
    input logic                                lk_take,
    input logic [             `LG_TABLE_W-1:0] lk_table,
    input logic                                lk_gen_slot,
    input logic                                ul_take,
    input logic [             `LG_TABLE_W-1:0] ul_table,
    input logic                                ul_gen_slot
);

  // Hazard of the key as the table stands in this cycle, release included
  logic hazard_now;
  always_comb begin
    hazard_now = 1'b0;
    for (int s = 0; s < `LG_NUM_USLOTS; s++) begin
      if (haz_valid[s] && !(haz_release_valid && haz_release_slot == `LG_USLOT_W'(s))
          && haz_key[s*`LG_KEY_W+:`LG_KEY_W] == t3_key) begin
        hazard_now = 1'b1;
      end
    end
  end

  logic gather_commit;
  assign gather_commit = commit && !t3_update;

  // A gather that meets a hazard waits in a WAIT_WRITE entry, its own or one
  // it merged into
  ap_hazard_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    gather_commit && hazard_now |=> waiting[$past(t3_target)])
  else $error("lg_track: gather of a row with a write pending committed to entry %0d, which does not wait",
              $past(t3_target));

  // A gather that meets no hazard never waits, unless an abort made its
  // entry an orphan in the same cycle
  ap_no_hazard_fetches :
  assert property (@(posedge clk) disable iff (!rst_n)
    gather_commit && !hazard_now |=> !waiting[$past(t3_target)] || orphan[$past(t3_target)])
  else $error("lg_track: gather with no write pending committed to WAIT_WRITE entry %0d", $past(t3_target));

  // Merges into landed entries are never linked, and every other merge is
  ap_direct_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && t3_merge |-> t3_direct == landed[t3_target])
  else $error("lg_track: merge into entry %0d sent %s while the entry is %s", t3_target,
              t3_direct ? "straight out" : "to the list", landed[t3_target] ? "landed" : "not landed");

  // An orphan's data is never written, so only lookups of aborting queues,
  // whose lanes drop them, may ever be linked to one
  ap_orphan_merge_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && t3_merge && orphan[t3_target] |-> abort_active[t3_queue])
  else $error("lg_track: lookup of running queue %0d merged into orphan entry %0d", t3_queue, t3_target);

  // A free never meets a waiter, nor a merge held in T3
  ap_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> count[free_entry*10+:10] == 10'd0 && !(t3_valid && t3_merge && t3_way_entry == free_entry))
  else $error("lg_track: entry %0d freed with %0d waiters or a merge in T3", free_entry,
              count[free_entry*10+:10]);

  // Table and generation slot of each entry, kept from its allocation
  logic [`LG_TABLE_W-1:0] entry_table[`LG_NUM_ENTRIES];
  logic                   entry_slot [`LG_NUM_ENTRIES];

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      entry_table[t3_target] <= t3_key[`LG_KEY_W-1-:`LG_TABLE_W];
      entry_slot[t3_target]  <= t3_key[`LG_ROW_W];
    end
  end

  // Entries an invalidate reaches, the one allocated in its cycle included
  logic [`LG_NUM_ENTRIES-1:0] inv_reach;
  always_comb begin
    for (int e = 0; e < `LG_NUM_ENTRIES; e++) begin
      if (alloc_valid && t3_target == `LG_ENTRY_W'(e)) begin
        inv_reach[e] = inv_valid && t3_key[`LG_KEY_W-1-:`LG_TABLE_W] == inv_table
                       && inv_slot_mask[t3_key[`LG_ROW_W]];
      end else begin
        inv_reach[e] = inv_valid && live[e] && entry_table[e] == inv_table && inv_slot_mask[entry_slot[e]];
      end
    end
  end

  logic [`LG_NUM_ENTRIES-1:0] inv_reach_past;
  always_ff @(posedge clk) inv_reach_past <= inv_reach;

  logic [`LG_NUM_ENTRIES-1:0] left_open;
  assign left_open = inv_reach_past & live & ~(nomerge & nofill);

  // A define invalidates its (table, slot), after which every entry of that
  // slot is no-merge and no-fill. A fetch that reads the new base and stride
  // then lands where no lookup can reach it.
  ap_define_marks :
  assert property (@(posedge clk) disable iff (!rst_n) |inv_reach |=> left_open == '0)
  else $error("lg_track: entries %h of an invalidated table slot left open to merges or fills", left_open);

  // Lookups from their take to their T3 commit, oldest first, each with
  // whether an invalidate of its table slot has come since the take. The
  // pipeline holds four, so eight means the model has lost step.
  localparam int PIPE_DEPTH = 8;

  logic [`LG_TABLE_W-1:0] pipe_table[PIPE_DEPTH];
  logic                   pipe_slot [PIPE_DEPTH];
  logic                   pipe_seen [PIPE_DEPTH];
  int                     pipe_count;

  function automatic logic inv_of(logic [`LG_TABLE_W-1:0] table_id, logic slot);
    return inv_valid && table_id == inv_table && inv_slot_mask[slot];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_count <= 0;
    end else begin
      automatic int n = pipe_count;
      for (int k = 0; k < PIPE_DEPTH; k++) begin
        if (k < n && inv_of(pipe_table[k], pipe_slot[k])) pipe_seen[k] <= 1'b1;
      end
      if (commit && n > 0) begin
        for (int k = 0; k < PIPE_DEPTH - 1; k++) begin
          pipe_table[k] <= pipe_table[k+1];
          pipe_slot[k]  <= pipe_slot[k+1];
          pipe_seen[k]  <= pipe_seen[k+1] || (k + 1 < n && inv_of(pipe_table[k+1], pipe_slot[k+1]));
        end
        n--;
      end
      if ((lk_take || ul_take) && n < PIPE_DEPTH) begin
        pipe_table[n] <= ul_take ? ul_table : lk_table;
        pipe_slot[n]  <= ul_take ? ul_gen_slot : lk_gen_slot;
        pipe_seen[n]  <= ul_take ? inv_of(ul_table, ul_gen_slot) : inv_of(lk_table, lk_gen_slot);
        n++;
      end
      pipe_count <= n;
    end
  end

  ap_pipe_model :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_count < PIPE_DEPTH && (!commit || (pipe_count > 0 && pipe_table[0] == t3_key[`LG_KEY_W-1-:`LG_TABLE_W]
                                            && pipe_slot[0] == t3_key[`LG_ROW_W])))
  else $error("lg_track: lookup order model out of step (%0d in the pipeline)", pipe_count);

  // A lookup that an invalidate of its table slot passed between its take
  // and T3 allocates a no-merge, no-fill entry. After a define, a lookup of
  // an ended bag would otherwise open an entry with the old span to lookups
  // of the new definition.
  logic stale_alloc;
  assign stale_alloc = alloc_valid && pipe_count > 0 && pipe_seen[0];

  ap_define_marks_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
    stale_alloc |=> nomerge[$past(t3_target)] && nofill[$past(t3_target)])
  else $error("lg_track: entry %0d allocated by a lookup that an invalidate passed is open to merges or fills",
              $past(t3_target));

  cp_define_marks_pipeline :
  cover property (@(posedge clk) disable iff (!rst_n) stale_alloc);

endmodule
