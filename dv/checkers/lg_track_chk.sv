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
    input logic [          `LG_NUM_USLOTS-1:0] haz_valid,
    input logic [`LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    input logic                                haz_release_valid,
    input logic [             `LG_USLOT_W-1:0] haz_release_slot,
    input logic [         `LG_NUM_ENTRIES-1:0] waiting,
    input logic [         `LG_NUM_ENTRIES-1:0] landed,
    input logic [         `LG_NUM_ENTRIES-1:0] orphan,
    input logic [      `LG_NUM_ENTRIES*10-1:0] count,
    input logic                                free_valid,
    input logic [             `LG_ENTRY_W-1:0] free_entry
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

  // A free never meets a waiter, nor a merge held in T3
  ap_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> count[free_entry*10+:10] == 10'd0 && !(t3_valid && t3_merge && t3_way_entry == free_entry))
  else $error("lg_track: entry %0d freed with %0d waiters or a merge in T3", free_entry,
              count[free_entry*10+:10]);

endmodule
