`include "lg_defines.vh"

// Gold and gate lg_track_entries side by side on the same inputs
module lg_track_entries_miter (
    input wire clk,
    input wire rst_n,
    input wire alloc_valid,
    input wire [`LG_ENTRY_W-1:0] alloc_entry,
    input wire alloc_wait,
    input wire alloc_orphan,
    input wire alloc_hashed,
    input wire alloc_update,
    input wire alloc_fill,
    input wire [`LG_USLOT_W-1:0] alloc_wait_slot,
    input wire [`LG_TABLE_W-1:0] alloc_table,
    input wire alloc_gen_slot,
    input wire link_valid,
    input wire [`LG_ENTRY_W-1:0] link_entry,
    input wire [`LG_QUEUE_W-1:0] link_queue,
    input wire take_valid,
    input wire [`LG_NUM_ENTRIES-1:0] take_mask,
    input wire ld_valid,
    input wire [`LG_ENTRY_W-1:0] ld_entry,
    input wire ld_error,
    input wire walk_start_valid,
    input wire [`LG_ENTRY_W-1:0] walk_start_entry,
    input wire walk_done_valid,
    input wire [`LG_ENTRY_W-1:0] walk_done_entry,
    input wire dd_valid,
    input wire [`LG_ENTRY_W-1:0] dd_entry,
    input wire wake_take_valid,
    input wire [`LG_ENTRY_W-1:0] wake_take_entry,
    input wire inv_valid,
    input wire [`LG_TABLE_W-1:0] inv_table,
    input wire [1:0] inv_slot_mask,
    input wire abort_valid,
    input wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input wire [`LG_NUM_QUEUES-1:0] abort_active,
    input wire [`LG_NUM_USLOTS-1:0] haz_release,
    input wire [`LG_QUEUE_W-1:0] probe_queue,
    input wire free_valid,
    input wire [`LG_ENTRY_W-1:0] free_entry
);

    wire [`LG_NUM_ENTRIES-1:0] gold_live;
    wire [`LG_NUM_ENTRIES-1:0] gold_open;
    wire [`LG_NUM_ENTRIES-1:0] gold_nomerge;
    wire [`LG_NUM_ENTRIES-1:0] gold_hashed;
    wire [`LG_NUM_ENTRIES-1:0] gold_fetching;
    wire [`LG_NUM_ENTRIES-1:0] gold_landed;
    wire [`LG_NUM_ENTRIES-1:0] gold_failed;
    wire [`LG_NUM_ENTRIES-1:0] gold_waiting;
    wire [`LG_NUM_ENTRIES-1:0] gold_wait_foreign;
    wire [`LG_NUM_ENTRIES-1:0] gold_mark_now;
    wire [`LG_NUM_ENTRIES-1:0] gold_walk_pending;
    wire [`LG_NUM_ENTRIES-1:0] gold_wake_pending;
    wire [`LG_NUM_ENTRIES-1:0] gold_releasing;
    wire [`LG_NUM_ENTRIES-1:0] gold_freeable;
    wire [`LG_NUM_ENTRIES*10-1:0] gold_count;
    wire [`LG_NUM_ENTRIES-1:0] gold_entry_orphan;
    wire [`LG_NUM_ENTRIES-1:0] gold_entry_nofill;
    wire [`LG_NUM_QUEUES-1:0] gold_q_busy;

    wire [`LG_NUM_ENTRIES-1:0] gate_live;
    wire [`LG_NUM_ENTRIES-1:0] gate_open;
    wire [`LG_NUM_ENTRIES-1:0] gate_nomerge;
    wire [`LG_NUM_ENTRIES-1:0] gate_hashed;
    wire [`LG_NUM_ENTRIES-1:0] gate_fetching;
    wire [`LG_NUM_ENTRIES-1:0] gate_landed;
    wire [`LG_NUM_ENTRIES-1:0] gate_failed;
    wire [`LG_NUM_ENTRIES-1:0] gate_waiting;
    wire [`LG_NUM_ENTRIES-1:0] gate_wait_foreign;
    wire [`LG_NUM_ENTRIES-1:0] gate_mark_now;
    wire [`LG_NUM_ENTRIES-1:0] gate_walk_pending;
    wire [`LG_NUM_ENTRIES-1:0] gate_wake_pending;
    wire [`LG_NUM_ENTRIES-1:0] gate_releasing;
    wire [`LG_NUM_ENTRIES-1:0] gate_freeable;
    wire [`LG_NUM_ENTRIES*10-1:0] gate_count;
    wire [`LG_NUM_ENTRIES-1:0] gate_entry_orphan;
    wire [`LG_NUM_ENTRIES-1:0] gate_entry_nofill;
    wire [`LG_NUM_QUEUES-1:0] gate_q_busy;

    lg_track_entries gold (
        .clk (clk),
        .rst_n (rst_n),
        .alloc_valid (alloc_valid),
        .alloc_entry (alloc_entry),
        .alloc_wait (alloc_wait),
        .alloc_orphan (alloc_orphan),
        .alloc_hashed (alloc_hashed),
        .alloc_update (alloc_update),
        .alloc_fill (alloc_fill),
        .alloc_wait_slot (alloc_wait_slot),
        .alloc_table (alloc_table),
        .alloc_gen_slot (alloc_gen_slot),
        .link_valid (link_valid),
        .link_entry (link_entry),
        .link_queue (link_queue),
        .take_valid (take_valid),
        .take_mask (take_mask),
        .ld_valid (ld_valid),
        .ld_entry (ld_entry),
        .ld_error (ld_error),
        .walk_start_valid (walk_start_valid),
        .walk_start_entry (walk_start_entry),
        .walk_done_valid (walk_done_valid),
        .walk_done_entry (walk_done_entry),
        .dd_valid (dd_valid),
        .dd_entry (dd_entry),
        .wake_take_valid (wake_take_valid),
        .wake_take_entry (wake_take_entry),
        .inv_valid (inv_valid),
        .inv_table (inv_table),
        .inv_slot_mask (inv_slot_mask),
        .abort_valid (abort_valid),
        .abort_mask (abort_mask),
        .abort_active (abort_active),
        .haz_release (haz_release),
        .probe_queue (probe_queue),
        .live (gold_live),
        .open (gold_open),
        .nomerge (gold_nomerge),
        .hashed (gold_hashed),
        .fetching (gold_fetching),
        .landed (gold_landed),
        .failed (gold_failed),
        .waiting (gold_waiting),
        .wait_foreign (gold_wait_foreign),
        .mark_now (gold_mark_now),
        .walk_pending (gold_walk_pending),
        .wake_pending (gold_wake_pending),
        .releasing (gold_releasing),
        .freeable (gold_freeable),
        .count (gold_count),
        .entry_orphan (gold_entry_orphan),
        .entry_nofill (gold_entry_nofill),
        .q_busy (gold_q_busy),
        .free_valid (free_valid),
        .free_entry (free_entry)
    );

    lg_track_entries_gate gate (
        .clk (clk),
        .rst_n (rst_n),
        .alloc_valid (alloc_valid),
        .alloc_entry (alloc_entry),
        .alloc_wait (alloc_wait),
        .alloc_orphan (alloc_orphan),
        .alloc_hashed (alloc_hashed),
        .alloc_update (alloc_update),
        .alloc_fill (alloc_fill),
        .alloc_wait_slot (alloc_wait_slot),
        .alloc_table (alloc_table),
        .alloc_gen_slot (alloc_gen_slot),
        .link_valid (link_valid),
        .link_entry (link_entry),
        .link_queue (link_queue),
        .take_valid (take_valid),
        .take_mask (take_mask),
        .ld_valid (ld_valid),
        .ld_entry (ld_entry),
        .ld_error (ld_error),
        .walk_start_valid (walk_start_valid),
        .walk_start_entry (walk_start_entry),
        .walk_done_valid (walk_done_valid),
        .walk_done_entry (walk_done_entry),
        .dd_valid (dd_valid),
        .dd_entry (dd_entry),
        .wake_take_valid (wake_take_valid),
        .wake_take_entry (wake_take_entry),
        .inv_valid (inv_valid),
        .inv_table (inv_table),
        .inv_slot_mask (inv_slot_mask),
        .abort_valid (abort_valid),
        .abort_mask (abort_mask),
        .abort_active (abort_active),
        .haz_release (haz_release),
        .probe_queue (probe_queue),
        .live (gate_live),
        .open (gate_open),
        .nomerge (gate_nomerge),
        .hashed (gate_hashed),
        .fetching (gate_fetching),
        .landed (gate_landed),
        .failed (gate_failed),
        .waiting (gate_waiting),
        .wait_foreign (gate_wait_foreign),
        .mark_now (gate_mark_now),
        .walk_pending (gate_walk_pending),
        .wake_pending (gate_wake_pending),
        .releasing (gate_releasing),
        .freeable (gate_freeable),
        .count (gate_count),
        .entry_orphan (gate_entry_orphan),
        .entry_nofill (gate_entry_nofill),
        .q_busy (gate_q_busy),
        .free_valid (free_valid),
        .free_entry (free_entry)
    );

    localparam N = `LG_NUM_ENTRIES;

    // Every output but nomerge, which only has to agree on open entries
    wire outputs_same = ({gold_live, gold_open, gold_hashed, gold_fetching, gold_landed, gold_failed,
                          gold_waiting, gold_wait_foreign, gold_mark_now, gold_walk_pending,
                          gold_wake_pending, gold_releasing, gold_freeable, gold_count, gold_entry_orphan,
                          gold_entry_nofill, gold_q_busy} ==
                         {gate_live, gate_open, gate_hashed, gate_fetching, gate_landed, gate_failed,
                          gate_waiting, gate_wait_foreign, gate_mark_now, gate_walk_pending,
                          gate_wake_pending, gate_releasing, gate_freeable, gate_count, gate_entry_orphan,
                          gate_entry_nofill, gate_q_busy});
    wire nomerge_open_same = (((gold_nomerge ^ gate_nomerge) & gold_open) == {N{1'b0}});

`define LG_SAME(path) (gold.path == gate.path)

    wire flags_same = `LG_SAME(open_reg) && `LG_SAME(nofill_reg) && `LG_SAME(orphan_reg) &&
                      `LG_SAME(hashed_reg) && `LG_SAME(walk_pending_reg) && `LG_SAME(walk_done_reg) &&
                      `LG_SAME(wake_pending_reg) && `LG_SAME(gen_slot_reg);
    wire nomerge_reg_same = (((gold.nomerge_reg ^ gate.nomerge_reg) & gold.open_reg) == {N{1'b0}});
    wire [N-1:0] entry_same;

    genvar e;
    generate
        for (e = 0; e < N; e = e + 1) begin : g_entry
            assign entry_same[e] = `LG_SAME(state_reg[e]) && `LG_SAME(table_reg[e]) &&
                                   `LG_SAME(wait_slot_reg[e]) && `LG_SAME(g_entry[e].count_reg) &&
                                   `LG_SAME(g_entry[e].qmask_reg);
        end
    endgenerate

`undef LG_SAME

    // Both copies start from the same register contents. The reset is a free
    // input, so the proof covers every reset sequence.
    reg first_reg = 1'b1;

    always @(posedge clk) begin
        first_reg <= 1'b0;
    end

    always @(*) begin
        if (first_reg) begin
            assume (flags_same && nomerge_reg_same && &entry_same);
        end
    end

    always @(*) begin
        assert (outputs_same);
        assert (nomerge_open_same);
        assert (flags_same);
        assert (nomerge_reg_same);
        assert (&entry_same);
    end

endmodule
