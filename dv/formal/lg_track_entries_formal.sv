`include "lg_defines.vh"

// Formal harness for lg_track_entries at a few entries, every input free.
// The shadow bit of an entry is set by its first allocation after reset.
module lg_track_entries_formal #(
    parameter NUM_ENTRIES = 4,
    parameter ENTRY_W     = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      alloc_valid,
    input wire [       ENTRY_W-1:0] alloc_entry,
    input wire                      alloc_wait,
    input wire                      alloc_orphan,
    input wire                      alloc_hashed,
    input wire                      alloc_update,
    input wire                      alloc_fill,
    input wire                      alloc_stale,
    input wire [   `LG_USLOT_W-1:0] alloc_wait_slot,
    input wire [   `LG_TABLE_W-1:0] alloc_table,
    input wire                      alloc_gen_slot,
    input wire                      link_valid,
    input wire [       ENTRY_W-1:0] link_entry,
    input wire [   `LG_QUEUE_W-1:0] link_queue,
    input wire                      take_valid,
    input wire [   NUM_ENTRIES-1:0] take_mask,
    input wire                      ld_valid,
    input wire [       ENTRY_W-1:0] ld_entry,
    input wire                      ld_error,
    input wire                      walk_start_valid,
    input wire [       ENTRY_W-1:0] walk_start_entry,
    input wire                      walk_done_valid,
    input wire [       ENTRY_W-1:0] walk_done_entry,
    input wire                      dd_valid,
    input wire [       ENTRY_W-1:0] dd_entry,
    input wire                      wake_take_valid,
    input wire [       ENTRY_W-1:0] wake_take_entry,
    input wire                      inv_valid,
    input wire [   `LG_TABLE_W-1:0] inv_table,
    input wire [               1:0] inv_slot_mask,
    input wire                      abort_valid,
    input wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input wire [`LG_NUM_QUEUES-1:0] abort_active,
    input wire [`LG_NUM_USLOTS-1:0] haz_release,
    input wire [   `LG_QUEUE_W-1:0] probe_queue,
    input wire                      free_valid,
    input wire [       ENTRY_W-1:0] free_entry
);

  wire [   NUM_ENTRIES-1:0] live;
  wire [   NUM_ENTRIES-1:0] open;
  wire [   NUM_ENTRIES-1:0] nomerge;
  wire [   NUM_ENTRIES-1:0] hashed;
  wire [   NUM_ENTRIES-1:0] fetching;
  wire [   NUM_ENTRIES-1:0] landed;
  wire [   NUM_ENTRIES-1:0] failed;
  wire [   NUM_ENTRIES-1:0] waiting;
  wire [   NUM_ENTRIES-1:0] wait_foreign;
  wire [   NUM_ENTRIES-1:0] mark_now;
  wire [   NUM_ENTRIES-1:0] walk_pending;
  wire [   NUM_ENTRIES-1:0] wake_pending;
  wire [   NUM_ENTRIES-1:0] releasing;
  wire [   NUM_ENTRIES-1:0] freeable;
  wire [NUM_ENTRIES*10-1:0] count;
  wire [   NUM_ENTRIES-1:0] entry_orphan;
  wire [   NUM_ENTRIES-1:0] entry_nofill;
  wire [`LG_NUM_QUEUES-1:0] q_busy;

  lg_track_entries #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .ENTRY_W    (ENTRY_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .alloc_wait      (alloc_wait),
      .alloc_orphan    (alloc_orphan),
      .alloc_hashed    (alloc_hashed),
      .alloc_update    (alloc_update),
      .alloc_fill      (alloc_fill),
      .alloc_stale     (alloc_stale),
      .alloc_wait_slot (alloc_wait_slot),
      .alloc_table     (alloc_table),
      .alloc_gen_slot  (alloc_gen_slot),
      .link_valid      (link_valid),
      .link_entry      (link_entry),
      .link_queue      (link_queue),
      .take_valid      (take_valid),
      .take_mask       (take_mask),
      .ld_valid        (ld_valid),
      .ld_entry        (ld_entry),
      .ld_error        (ld_error),
      .walk_start_valid(walk_start_valid),
      .walk_start_entry(walk_start_entry),
      .walk_done_valid (walk_done_valid),
      .walk_done_entry (walk_done_entry),
      .dd_valid        (dd_valid),
      .dd_entry        (dd_entry),
      .wake_take_valid (wake_take_valid),
      .wake_take_entry (wake_take_entry),
      .inv_valid       (inv_valid),
      .inv_table       (inv_table),
      .inv_slot_mask   (inv_slot_mask),
      .abort_valid     (abort_valid),
      .abort_mask      (abort_mask),
      .abort_active    (abort_active),
      .haz_release     (haz_release),
      .probe_queue     (probe_queue),
      .live            (live),
      .open            (open),
      .nomerge         (nomerge),
      .hashed          (hashed),
      .fetching        (fetching),
      .landed          (landed),
      .failed          (failed),
      .waiting         (waiting),
      .wait_foreign    (wait_foreign),
      .mark_now        (mark_now),
      .walk_pending    (walk_pending),
      .wake_pending    (wake_pending),
      .releasing       (releasing),
      .freeable        (freeable),
      .count           (count),
      .entry_orphan    (entry_orphan),
      .entry_nofill    (entry_nofill),
      .q_busy          (q_busy),
      .free_valid      (free_valid),
      .free_entry      (free_entry)
  );

  reg reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Entries allocated since reset
  reg     [NUM_ENTRIES-1:0] allocated;
  integer                   e;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      if (!rst_n) allocated[e] <= 1'b0;
      else if (alloc_valid && alloc_entry == e) allocated[e] <= 1'b1;
    end
  end

  // An entry opens only at an allocation, which also writes its nomerge
  // flag, so the reset value of the flag is never seen by an open entry.
  // An open entry is live, and a failed or orphaned one is closed.
  always @(*) begin
    if (reset_seen && rst_n) begin
      for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
        if (open[e]) begin
          assert (allocated[e]);
          assert (live[e]);
          assert (!failed[e]);
          assert (!entry_orphan[e]);
        end
      end
    end
  end

  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (open[NUM_ENTRIES-1] && landed[NUM_ENTRIES-1]);
    end
  end

endmodule
