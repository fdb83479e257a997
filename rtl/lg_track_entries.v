`include "lg_defines.vh"

// Tracker entry flops: state, merge and fill bits, queue mask and waiter
// count of all 512 entries. Every event writes these flops directly in the
// cycle it arrives (allocation and link from T3, landing, walk, delivery
// reports, invalidate, abort and hazard release), and the same-cycle marks
// are given out so that T2 can forward them into its decision. The count
// holds linked waiters and merges into the landed entry alike.
module lg_track_entries #(
    parameter NUM_ENTRIES = `LG_NUM_ENTRIES,
    parameter ENTRY_W     = `LG_ENTRY_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // T3 allocation and link
    input  wire                      alloc_valid,
    input  wire [       ENTRY_W-1:0] alloc_entry,
    input  wire                      alloc_wait,
    input  wire                      alloc_orphan,
    input  wire                      alloc_hashed,
    input  wire                      alloc_update,
    input  wire                      alloc_fill,
    input  wire                      alloc_stale,
    input  wire [   `LG_USLOT_W-1:0] alloc_wait_slot,
    input  wire [   `LG_TABLE_W-1:0] alloc_table,
    input  wire                      alloc_gen_slot,
    input  wire                      link_valid,
    input  wire [       ENTRY_W-1:0] link_entry,
    input  wire [   `LG_QUEUE_W-1:0] link_queue,
    input  wire                      take_valid,
    input  wire [   NUM_ENTRIES-1:0] take_mask,
    // Landing, walk and delivery reports
    input  wire                      ld_valid,
    input  wire [       ENTRY_W-1:0] ld_entry,
    input  wire                      ld_error,
    input  wire                      walk_start_valid,
    input  wire [       ENTRY_W-1:0] walk_start_entry,
    input  wire                      walk_done_valid,
    input  wire [       ENTRY_W-1:0] walk_done_entry,
    input  wire                      dd_valid,
    input  wire [       ENTRY_W-1:0] dd_entry,
    input  wire                      wake_take_valid,
    input  wire [       ENTRY_W-1:0] wake_take_entry,
    // Reconfiguration
    input  wire                      inv_valid,
    input  wire [   `LG_TABLE_W-1:0] inv_table,
    input  wire [               1:0] inv_slot_mask,
    input  wire                      abort_valid,
    input  wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [`LG_NUM_QUEUES-1:0] abort_active,
    input  wire [`LG_NUM_USLOTS-1:0] haz_release,
    // Queue of the lookup in T2
    input  wire [   `LG_QUEUE_W-1:0] probe_queue,
    // State out
    output wire [   NUM_ENTRIES-1:0] live,
    output wire [   NUM_ENTRIES-1:0] open,
    output wire [   NUM_ENTRIES-1:0] nomerge,
    output wire [   NUM_ENTRIES-1:0] hashed,
    output wire [   NUM_ENTRIES-1:0] fetching,
    output wire [   NUM_ENTRIES-1:0] landed,
    output wire [   NUM_ENTRIES-1:0] failed,
    output wire [   NUM_ENTRIES-1:0] waiting,
    output wire [   NUM_ENTRIES-1:0] wait_foreign,
    output wire [   NUM_ENTRIES-1:0] mark_now,
    output wire [   NUM_ENTRIES-1:0] walk_pending,
    output wire [   NUM_ENTRIES-1:0] wake_pending,
    output wire [   NUM_ENTRIES-1:0] releasing,
    output wire [   NUM_ENTRIES-1:0] freeable,
    output wire [NUM_ENTRIES*10-1:0] count,
    output wire [   NUM_ENTRIES-1:0] entry_orphan,
    output wire [   NUM_ENTRIES-1:0] entry_nofill,
    output wire [`LG_NUM_QUEUES-1:0] q_busy,
    input  wire                      free_valid,
    input  wire [       ENTRY_W-1:0] free_entry
);

    localparam N = NUM_ENTRIES;
    localparam COUNT_W = 10;

    reg [`LG_TS_W-1:0] state_reg[0:N-1];
    reg [N-1:0] open_reg;
    reg [N-1:0] nomerge_reg;
    reg [N-1:0] nofill_reg;
    reg [N-1:0] orphan_reg;
    reg [N-1:0] hashed_reg;
    reg [N-1:0] walk_pending_reg;
    reg [N-1:0] walk_done_reg;
    reg [N-1:0] wake_pending_reg;
    reg [`LG_TABLE_W-1:0] table_reg[0:N-1];
    reg [N-1:0] gen_slot_reg;
    reg [`LG_USLOT_W-1:0] wait_slot_reg[0:N-1];

    wire [`LG_NUM_QUEUES-1:0] link_qbit = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1} << link_queue;
    wire [`LG_NUM_QUEUES-1:0] probe_qbit = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1} << probe_queue;

    wire [`LG_NUM_QUEUES-1:0] busy_bits[0:N-1];

    // Invalidate match of the allocation, shared by every entry
    wire alloc_inv_match = (alloc_table == inv_table) && inv_slot_mask[alloc_gen_slot];

    genvar e;
    generate
        for (e = 0; e < N; e = e + 1) begin : g_entry
            // Kept per entry rather than as arrays, so that synthesis sees
            // flops and infers no RAM for them
            reg [COUNT_W-1:0] count_reg;
            reg [`LG_NUM_QUEUES-1:0] qmask_reg;

            wire is_alloc = alloc_valid && (alloc_entry == e);
            wire is_link = link_valid && (link_entry == e);
            wire is_land = ld_valid && (ld_entry == e);
            wire is_free = free_valid && (free_entry == e);
            wire is_dd = dd_valid && (dd_entry == e);
            wire is_walk_start = walk_start_valid && (walk_start_entry == e);
            wire is_walk_done = walk_done_valid && (walk_done_entry == e);
            wire is_wake_take = wake_take_valid && (wake_take_entry == e);
            wire is_live = (state_reg[e] != `LG_TS_FREE);
            wire is_wait = (state_reg[e] == `LG_TS_WAIT_WRITE);

            // Invalidate covers an entry allocated in the same cycle, and one
            // whose lookup it passed in T0 to T3 (alloc_stale). Both matches
            // are formed ahead of T3's commit, which only selects one.
            wire entry_inv_match = is_live && (table_reg[e] == inv_table) && inv_slot_mask[gen_slot_reg[e]];
            wire inv_hit = is_alloc ? (inv_valid && alloc_inv_match) || alloc_stale : inv_valid && entry_inv_match;

            // Abort orphans unlanded entries of a newly aborted queue that
            // no running queue waits on, counting a same-cycle link. Orphan
            // allocations are marked too, so that T2 never merges into one.
            wire [`LG_NUM_QUEUES-1:0] mask_now = qmask_reg | (is_link ? link_qbit : {`LG_NUM_QUEUES{1'b0}});
            wire sole_queue = (|(mask_now & abort_mask)) && !(|(mask_now & ~abort_active));
            wire unlanded = (state_reg[e] == `LG_TS_FETCHING) || is_wait;
            wire orphan_hit = abort_valid && is_live && !is_alloc && unlanded && !orphan_reg[e] && sole_queue;

            // An abort in the release cycle wins, so the entry is walked and
            // never fetched.
            wire release_hit = is_wait && !orphan_reg[e] && !orphan_hit && haz_release[wait_slot_reg[e]];

            assign mark_now[e] = inv_hit || orphan_hit || (is_alloc && alloc_orphan) || (take_valid && take_mask[e]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    state_reg[e]        <= `LG_TS_FREE;
                    open_reg[e]         <= 1'b0;
                    nomerge_reg[e]      <= 1'b0;
                    nofill_reg[e]       <= 1'b0;
                    orphan_reg[e]       <= 1'b0;
                    hashed_reg[e]       <= 1'b0;
                    walk_pending_reg[e] <= 1'b0;
                    walk_done_reg[e]    <= 1'b0;
                    wake_pending_reg[e] <= 1'b0;
                    count_reg           <= {COUNT_W{1'b0}};
                    qmask_reg           <= {`LG_NUM_QUEUES{1'b0}};
                    table_reg[e]        <= {`LG_TABLE_W{1'b0}};
                    gen_slot_reg[e]     <= 1'b0;
                    wait_slot_reg[e]    <= {`LG_USLOT_W{1'b0}};
                end else if (is_alloc) begin
                    state_reg[e]        <= alloc_wait ? `LG_TS_WAIT_WRITE : `LG_TS_FETCHING;
                    open_reg[e]         <= !alloc_orphan;
                    nomerge_reg[e]      <= alloc_update || inv_hit || alloc_orphan;
                    nofill_reg[e]       <= alloc_update || inv_hit || !alloc_fill || alloc_orphan;
                    orphan_reg[e]       <= alloc_orphan;
                    hashed_reg[e]       <= alloc_hashed;
                    walk_pending_reg[e] <= alloc_orphan && alloc_wait;
                    walk_done_reg[e]    <= 1'b0;
                    wake_pending_reg[e] <= 1'b0;
                    count_reg           <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
                    qmask_reg           <= link_qbit;
                    table_reg[e]        <= alloc_table;
                    gen_slot_reg[e]     <= alloc_gen_slot;
                    wait_slot_reg[e]    <= alloc_wait_slot;
                end else if (is_free) begin
                    state_reg[e]        <= `LG_TS_FREE;
                    open_reg[e]         <= 1'b0;
                    orphan_reg[e]       <= 1'b0;
                    walk_done_reg[e]    <= 1'b0;
                    wake_pending_reg[e] <= 1'b0;
                    qmask_reg           <= {`LG_NUM_QUEUES{1'b0}};
                end else begin
                    // A landed entry stays open until it is freed, and a
                    // failed one takes no more merges
                    if (is_land) begin
                        state_reg[e] <= ld_error ? `LG_TS_ERROR : `LG_TS_LANDED;
                        if (ld_error) begin
                            open_reg[e] <= 1'b0;
                        end
                        walk_pending_reg[e] <= 1'b1;
                        wake_pending_reg[e] <= 1'b0;
                    end else if (release_hit) begin
                        state_reg[e]        <= `LG_TS_FETCHING;
                        wake_pending_reg[e] <= 1'b1;
                    end else if (is_wake_take) begin
                        wake_pending_reg[e] <= 1'b0;
                    end

                    // A WAIT_WRITE orphan has no read to wait for, so its
                    // waiters are walked at once.
                    if (orphan_hit) begin
                        orphan_reg[e] <= 1'b1;
                        open_reg[e]   <= 1'b0;
                        if (is_wait) begin
                            walk_pending_reg[e] <= 1'b1;
                        end
                    end
                    if (mark_now[e]) begin
                        nomerge_reg[e] <= 1'b1;
                        nofill_reg[e]  <= 1'b1;
                    end

                    // Walk and reports
                    if (is_walk_start) begin
                        walk_pending_reg[e] <= 1'b0;
                    end
                    if (is_walk_done) begin
                        walk_done_reg[e] <= 1'b1;
                    end
                    case ({
                        is_link, is_dd
                    })
                        2'b10:   count_reg <= count_reg + 1'b1;
                        2'b01:   count_reg <= count_reg - 1'b1;
                        default: count_reg <= count_reg;
                    endcase
                    if (is_link) begin
                        qmask_reg <= mask_now;
                    end
                end
            end

            assign live[e] = is_live;
            assign open[e] = open_reg[e];
            assign nomerge[e] = nomerge_reg[e];
            assign hashed[e] = hashed_reg[e];
            assign fetching[e] = (state_reg[e] == `LG_TS_FETCHING);
            assign failed[e] = (state_reg[e] == `LG_TS_ERROR);
            assign waiting[e] = is_wait;
            assign wait_foreign[e] = is_wait && (|(qmask_reg & ~probe_qbit));
            assign walk_pending[e] = walk_pending_reg[e];
            assign wake_pending[e] = wake_pending_reg[e];
            assign releasing[e] = release_hit;
            assign count[e*COUNT_W+:COUNT_W] = count_reg;
            assign freeable[e]     = ((state_reg[e] == `LG_TS_LANDED) || (state_reg[e] == `LG_TS_ERROR)
                                      || (is_wait && orphan_reg[e]))
                                     && walk_done_reg[e] && (count_reg == {COUNT_W{1'b0}});
            assign entry_orphan[e] = orphan_reg[e];
            assign entry_nofill[e] = nofill_reg[e];
            assign landed[e] = (state_reg[e] == `LG_TS_LANDED);

            // After an abort only orphans that still wait for their read
            // keep the queue busy. Shared entries deliver to the other
            // queues, and the aborted queue's waiters are dropped later.
            assign busy_bits[e] = (orphan_reg[e] && (state_reg[e] == `LG_TS_FETCHING)) ? qmask_reg
                                                                                    : {`LG_NUM_QUEUES{1'b0}};
        end
    endgenerate

    // Queues with an orphan being read
    reg     [`LG_NUM_QUEUES-1:0] busy_any;
    integer                      i;
    always @(*) begin
        busy_any = {`LG_NUM_QUEUES{1'b0}};
        for (i = 0; i < N; i = i + 1) begin
            busy_any = busy_any | busy_bits[i];
        end
    end
    assign q_busy = busy_any;

endmodule
