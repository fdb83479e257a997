`include "lg_defines.vh"

// Formal harness for lg_track at a small size. Lookups use four waiters
// (window slots 0 to 3 of lane 0), two queues, two tables and four rows, so
// keys meet in every bucket. A model of the waiters and entries checks that
// no waiter is lost or walked twice, that an entry is freed only once its
// last waiter has been delivered, and that one key has at most one open fetch.
// With FAIR set, the memory and the sinks are fair from reset, queue 0 can be
// aborted once, and only the progress bounds are checked, because the
// solver does not reach their depth with every property in the frame. With
// NARROW set, one queue looks up two keys of one beat into the lowest free
// window slot, the sinks are always ready and every fetch lands without
// error exactly MEM_BOUND cycles after its request, which takes the safety
// properties past the first free and reuse.
module lg_track_small_formal #(
    parameter BUCKET_W     = 1,
    parameter WAY_W        = 1,
    parameter CHUNK_W      = `LG_CHUNK_W,
    parameter FAIR         = 0,
    parameter MEM_BOUND    = 2,
    parameter SINK_BOUND   = 1,
    parameter WALK_BOUND   = 20,
    parameter ABORT_BOUND  = 20,
    parameter NARROW       = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   inv_valid_in,
    input wire                   inv_table_low_in,
    input wire [            1:0] inv_slot_mask,
    input wire                   lk_valid,
    input wire [            1:0] lk_job_low_in,
    input wire [            1:0] lk_slot_in,
    input wire                   lk_table_low_in,
    input wire [            1:0] lk_row_low_in,
    input wire [            1:0] lk_beats_less_in,
    input wire                   rq_ready_in,
    input wire                   ld_valid,
    input wire [BUCKET_W+WAY_W-1:0] ld_entry,
    input wire                   ld_error_in,
    input wire                   wk_ready_in,
    input wire                   abort
);

  localparam ENTRY_W = BUCKET_W + WAY_W;
  localparam N = 1 << ENTRY_W;
  localparam KEY_W = `LG_KEY_W;
  localparam WAITERS = 4;
  localparam [CHUNK_W-1:0] MERGE_REACH = (1 << CHUNK_W) / 2;

  // Inputs that the narrow task ties off
  wire                   narrow = NARROW != 0;
  wire                   inv_valid = !narrow && inv_valid_in;
  wire                   inv_table_low = !narrow && inv_table_low_in;
  wire [            1:0] lk_job_low = narrow ? 2'd0 : lk_job_low_in;
  wire                   lk_table_low = !narrow && lk_table_low_in;
  wire [            1:0] lk_row_low = narrow ? {1'b0, lk_row_low_in[0]} : lk_row_low_in;
  wire [            1:0] lk_beats_less = narrow ? 2'd0 : lk_beats_less_in;
  wire                   rq_ready = narrow || rq_ready_in;
  wire                   wk_ready = narrow || wk_ready_in;
  wire                   ld_error = !narrow && ld_error_in;
  reg  [            1:0] lk_slot;

  // Lookups come from jobs 0 to 3 (queues 0 and 1), tables 0 and 1 of
  // generation slot 0 and rows 0 to 3, and span 1 to 4 beats. The inputs are
  // narrowed here rather than assumed, which keeps the free bits out of the
  // model.
  wire                   lk_gen_slot = 1'b0;
  wire [            1:0] ld_resp = ld_error ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
  wire [  `LG_JOB_W-1:0] lk_job = {{(`LG_JOB_W - 2) {1'b0}}, lk_job_low};
  wire [`LG_TABLE_W-1:0] lk_table = {{(`LG_TABLE_W - 1) {1'b0}}, lk_table_low};
  wire [`LG_TABLE_W-1:0] inv_table = {{(`LG_TABLE_W - 1) {1'b0}}, inv_table_low};
  wire [  `LG_ROW_W-1:0] lk_row = {{(`LG_ROW_W - 2) {1'b0}}, lk_row_low};
  wire [`LG_BEATS_W-1:0] lk_beats = {{(`LG_BEATS_W - 2) {1'b0}}, lk_beats_less} + 1'b1;

  wire [ `LG_NUM_QUEUES-1:0] track_q_busy;
  wire                       haz_take_valid;
  wire [    `LG_USLOT_W-1:0] haz_take_slot;
  wire [      `LG_KEY_W-1:0] haz_take_key;
  wire [ `LG_NUM_USLOTS-1:0] haz_write_ok;
  wire                       trk_init_done;
  wire                       lk_ready;
  wire                       ul_ready;
  wire                       rq_valid;
  wire [        ENTRY_W-1:0] rq_entry;
  wire [    `LG_TABLE_W-1:0] rq_table;
  wire                       rq_gen_slot;
  wire [      `LG_ROW_W-1:0] rq_row;
  wire [        CHUNK_W-1:0] rq_chunk;
  wire [    `LG_BEATS_W-1:0] rq_beats;
  wire                       rq_fill;
  wire [              N-1:0] entry_orphan;
  wire [              N-1:0] entry_nofill;
  wire                       ld_ready;
  wire                       wk_valid;
  wire [   `LG_WAITER_W-1:0] wk_waiter;
  wire [        ENTRY_W-1:0] wk_entry;
  wire [        CHUNK_W-1:0] wk_chunk;
  wire                       wk_error;
  wire [                1:0] wk_resp;
  reg                        dd_valid;
  reg  [        ENTRY_W-1:0] dd_entry;

  // Abort of queue 0, held active once raised
  reg                        aborted;
  wire                       abort_now = FAIR != 0 && rst_n && abort && !aborted;
  wire [ `LG_NUM_QUEUES-1:0] abort_bits = {{(`LG_NUM_QUEUES - 1) {1'b0}}, abort_now || aborted};

  // Updates and hazards are held off. No context is written, so each job
  // keeps its free initial cache enable for the whole run.
  lg_track #(
      .BUCKET_W   (BUCKET_W),
      .WAY_W      (WAY_W),
      .NUM_WAITERS(WAITERS),
      .CHUNK_W    (CHUNK_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort_valid      (abort_now),
      .abort_mask       ({{(`LG_NUM_QUEUES - 1) {1'b0}}, abort_now}),
      .abort_active     (abort_bits),
      .track_q_busy     (track_q_busy),
      .inv_valid        (inv_valid),
      .inv_table        (inv_table),
      .inv_slot_mask    (inv_slot_mask),
      .haz_valid        ({`LG_NUM_USLOTS{1'b0}}),
      .haz_key          ({(`LG_NUM_USLOTS * `LG_KEY_W) {1'b0}}),
      .haz_take_valid   (haz_take_valid),
      .haz_take_slot    (haz_take_slot),
      .haz_take_key     (haz_take_key),
      .haz_write_ok     (haz_write_ok),
      .haz_release_valid(1'b0),
      .haz_release_slot ({`LG_USLOT_W{1'b0}}),
      .jctx_valid       (1'b0),
      .jctx_job         ({`LG_JOB_W{1'b0}}),
      .jctx_cache       (1'b0),
      .job_valid        ({`LG_NUM_JOBS{1'b1}}),
      .trk_init_done    (trk_init_done),
      .lk_valid         (lk_valid),
      .lk_ready         (lk_ready),
      .lk_job           (lk_job),
      .lk_lane          ({`LG_LANE_W{1'b0}}),
      .lk_bank          (1'b0),
      .lk_slot          ({{(`LG_WIN_W - 2) {1'b0}}, lk_slot}),
      .lk_table         (lk_table),
      .lk_gen_slot      (lk_gen_slot),
      .lk_row           (lk_row),
      .lk_beats         (lk_beats),
      .ul_valid         (1'b0),
      .ul_ready         (ul_ready),
      .ul_slot          ({`LG_USLOT_W{1'b0}}),
      .ul_job           ({`LG_JOB_W{1'b0}}),
      .ul_table         ({`LG_TABLE_W{1'b0}}),
      .ul_gen_slot      (1'b0),
      .ul_row           ({`LG_ROW_W{1'b0}}),
      .ul_beats         ({`LG_BEATS_W{1'b0}}),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_entry         (rq_entry),
      .rq_table         (rq_table),
      .rq_gen_slot      (rq_gen_slot),
      .rq_row           (rq_row),
      .rq_chunk         (rq_chunk),
      .rq_beats         (rq_beats),
      .rq_fill          (rq_fill),
      .entry_orphan     (entry_orphan),
      .entry_nofill     (entry_nofill),
      .ld_valid         (ld_valid),
      .ld_entry         (ld_entry),
      .ld_error         (ld_error),
      .ld_resp          (ld_resp),
      .ld_ready         (ld_ready),
      .wk_valid         (wk_valid),
      .wk_ready         (wk_ready),
      .wk_waiter        (wk_waiter),
      .wk_entry         (wk_entry),
      .wk_chunk         (wk_chunk),
      .wk_error         (wk_error),
      .wk_resp          (wk_resp),
      .dd_valid         (dd_valid),
      .dd_entry         (dd_entry)
  );

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Events. Nothing is taken in a reset cycle, because lg_top forces every
  // valid and ready low then.
  wire               lk_take = rst_n && lk_valid && lk_ready;
  wire               rq_take = rst_n && rq_valid && rq_ready;
  wire               ld_take = rst_n && ld_valid && ld_ready;
  wire               wk_take = rst_n && wk_valid && wk_ready;
  wire               link = rst_n && u_dut.commit;
  wire               alloc = rst_n && u_dut.alloc_valid;
  wire               free = rst_n && u_dut.free_valid;
  wire [        1:0] link_waiter = u_dut.s3_waiter_reg[1:0];
  wire [ENTRY_W-1:0] link_entry = u_dut.s3_target;
  wire [ENTRY_W-1:0] free_entry = u_dut.free_entry;
  wire [        1:0] wk_slot = wk_waiter[1:0];
  wire [  KEY_W-1:0] lk_key = {lk_table, lk_gen_slot, lk_row};
  wire [  KEY_W-1:0] rq_key = {rq_table, rq_gen_slot, rq_row};
  wire               lk_queue = lk_job[1];

  always @(posedge clk) begin
    if (!rst_n) aborted <= 1'b0;
    else if (abort_now) aborted <= 1'b1;
  end

  // lg_assemble reports each walked waiter delivered in the next cycle
  always @(posedge clk) begin
    dd_valid <= wk_take;
    dd_entry <= wk_entry;
  end

  // Waiter model
  reg [  WAITERS-1:0] waiter_busy;
  reg [  WAITERS-1:0] waiter_linked;
  reg [  WAITERS-1:0] waiter_queue;
  reg [    KEY_W-1:0] waiter_key    [0:WAITERS-1];
  reg [  ENTRY_W-1:0] waiter_entry  [0:WAITERS-1];
  reg [          7:0] waiter_age    [0:WAITERS-1];

  // Entry model: key and first chunk at allocation, queues linked, waiters
  // linked and not yet walked or delivered, and the fetch
  reg [    KEY_W-1:0] entry_key     [      0:N-1];
  reg [      CHUNK_W-1:0] entry_chunk [      0:N-1];
  reg [          1:0] entry_queues  [      0:N-1];
  reg [          2:0] entry_unwalked[      0:N-1];
  reg [          2:0] entry_pending [      0:N-1];
  reg [        N-1:0] fetch_open;
  reg [        N-1:0] fetch_landed;
  reg [          7:0] fetch_age     [      0:N-1];

  integer i;

  // The narrow task takes the lowest free window slot
  reg [1:0] lowest_free;

  always @(*) begin
    lowest_free = 2'd0;
    for (i = WAITERS - 1; i >= 0; i = i - 1) begin
      if (!waiter_busy[i]) lowest_free = i[1:0];
    end
    lk_slot = narrow ? lowest_free : lk_slot_in;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiter_busy  <= {WAITERS{1'b0}};
      waiter_linked <= {WAITERS{1'b0}};
      fetch_open   <= {N{1'b0}};
      fetch_landed <= {N{1'b0}};
      for (i = 0; i < WAITERS; i = i + 1) waiter_age[i] <= 8'd0;
      for (i = 0; i < N; i = i + 1) begin
        entry_unwalked[i] <= 3'd0;
        entry_pending[i]  <= 3'd0;
        entry_queues[i]   <= 2'b00;
        fetch_age[i]      <= 8'd0;
      end
    end else begin
      for (i = 0; i < WAITERS; i = i + 1) begin
        if (lk_take && lk_slot == i) begin
          waiter_busy[i]   <= 1'b1;
          waiter_linked[i] <= 1'b0;
          waiter_queue[i]  <= lk_queue;
          waiter_key[i]    <= lk_key;
          waiter_age[i]    <= 8'd0;
        end else begin
          if (link && link_waiter == i) begin
            waiter_linked[i] <= 1'b1;
            waiter_entry[i]  <= link_entry;
          end
          if (wk_take && wk_slot == i) waiter_busy[i] <= 1'b0;
          if (waiter_busy[i] && waiter_age[i] != 8'hff) waiter_age[i] <= waiter_age[i] + 8'd1;
        end
      end
      for (i = 0; i < N; i = i + 1) begin
        if (alloc && u_dut.alloc_entry == i) begin
          entry_key[i]    <= u_dut.s3_key_reg;
          entry_chunk[i]  <= u_dut.first_chunk;
          entry_queues[i] <= 2'b01 << u_dut.s3_queue[0];
          fetch_landed[i] <= 1'b0;
        end else if (link && link_entry == i) begin
          entry_queues[i] <= entry_queues[i] | (2'b01 << u_dut.s3_queue[0]);
        end
        entry_unwalked[i] <= entry_unwalked[i] + (link && link_entry == i) - (wk_take && wk_entry == i);
        entry_pending[i]  <= entry_pending[i] + (link && link_entry == i) - (dd_valid && dd_entry == i);
        if (rq_take && rq_entry == i) fetch_open[i] <= 1'b1;
        if (ld_take && ld_entry == i) begin
          fetch_open[i]   <= 1'b0;
          fetch_landed[i] <= 1'b1;
        end
        if (!fetch_open[i] || (ld_take && ld_entry == i)) fetch_age[i] <= 8'd0;
        else if (fetch_age[i] != 8'hff) fetch_age[i] <= fetch_age[i] + 8'd1;
      end
    end
  end

  // What lg_index and lg_fetch promise. A window slot is not looked up again
  // before it has been walked, and a landing names a fetch that has been
  // requested and has not landed.
  always @(*) begin
    if (reset_seen && rst_n) begin
      if (ld_valid) assume (fetch_open[ld_entry]);
      if (lk_valid) assume (!waiter_busy[lk_slot]);
    end
  end

  // Entries with an open fetch that a lookup of their key must merge into:
  // hashed, mergeable, allocated without waiting for a write, and within
  // merge reach of the ring head. The set only grows by allocation, so it is
  // enough to check each hashed gather allocation against it.
  wire [CHUNK_W-1:0] ring_head = u_dut.first_chunk;
  reg  [        N-1:0] entry_plain;
  reg                  fetch_twice;

  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (alloc && u_dut.alloc_entry == i) entry_plain[i] <= !u_dut.alloc_wait;
    end
  end

  always @(*) begin
    fetch_twice = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (alloc && u_dut.s3_hashed_reg && !u_dut.s3_update_reg && u_dut.alloc_entry != i && entry_plain[i]
          && u_dut.e_live[i] && u_dut.e_hashed[i] && u_dut.e_open[i] && !u_dut.e_nomerge[i] && u_dut.e_fetching[i]
          && (ring_head - entry_chunk[i] < MERGE_REACH) && entry_key[i] == u_dut.s3_key_reg)
        fetch_twice = 1'b1;
    end
  end

  // Lookups from their take to their T3 commit, oldest first, with whether
  // an invalidate of their table slot has come since the take
  localparam PIPE = 5;
  reg [PIPE-1:0] pipe_table;
  reg [PIPE-1:0] pipe_seen;
  reg [     2:0] pipe_count;
  reg [PIPE-1:0] pipe_table_next;
  reg [PIPE-1:0] pipe_seen_next;
  reg [     2:0] pipe_count_next;
  reg            stale_alloc_reg;
  reg [ENTRY_W-1:0] stale_entry_reg;

  always @(*) begin
    pipe_table_next = pipe_table;
    pipe_count_next = pipe_count;
    for (i = 0; i < PIPE; i = i + 1) begin
      pipe_seen_next[i] = pipe_seen[i] || (inv_valid && pipe_table[i] == inv_table_low && inv_slot_mask[lk_gen_slot]);
    end
    if (link && pipe_count != 3'd0) begin
      pipe_table_next = pipe_table_next >> 1;
      pipe_seen_next  = pipe_seen_next >> 1;
      pipe_count_next = pipe_count_next - 3'd1;
    end
    if (lk_take && pipe_count_next < PIPE) begin
      pipe_table_next[pipe_count_next] = lk_table_low;
      pipe_seen_next[pipe_count_next]  = inv_valid && lk_table_low == inv_table_low && inv_slot_mask[lk_gen_slot];
      pipe_count_next = pipe_count_next + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_count      <= 3'd0;
      pipe_table      <= {PIPE{1'b0}};
      pipe_seen       <= {PIPE{1'b0}};
      stale_alloc_reg <= 1'b0;
    end else begin
      pipe_count      <= pipe_count_next;
      pipe_table      <= pipe_table_next;
      pipe_seen       <= pipe_seen_next;
      stale_alloc_reg <= alloc && pipe_count != 3'd0 && pipe_seen[0];
    end
    stale_entry_reg <= u_dut.alloc_entry;
  end

  // Properties
  always @(*) begin
    if (reset_seen && rst_n && FAIR == 0) begin
      // The order model keeps step with the pipeline
      assert (pipe_count < PIPE);
      if (link) begin
        assert (pipe_count != 3'd0);
        assert (pipe_table[0] == u_dut.s3_key_reg[KEY_W-`LG_TABLE_W]);
      end

      // A lookup that an invalidate of its table slot passed between its
      // take and T3 allocates a no-merge, no-fill entry
      if (stale_alloc_reg) assert (u_dut.e_nomerge[stale_entry_reg] && entry_nofill[stale_entry_reg]);

      // A fetch is requested once per allocation, for the entry's own key
      if (rq_take) begin
        assert (!fetch_open[rq_entry]);
        assert (rq_key == entry_key[rq_entry]);
      end

      // A waiter is walked once, from the landed entry it was linked to
      if (wk_take) begin
        assert (waiter_busy[wk_slot]);
        assert (waiter_linked[wk_slot]);
        assert (waiter_entry[wk_slot] == wk_entry);
        assert (entry_key[wk_entry] == waiter_key[wk_slot]);
        assert (fetch_landed[wk_entry]);
      end

      // An entry is freed only after its last waiter was walked and delivered
      if (free) begin
        assert (entry_unwalked[free_entry] == 3'd0);
        assert (entry_pending[free_entry] == 3'd0);
        assert (!fetch_open[free_entry]);
        assert (fetch_landed[free_entry]);
      end

      // A linked waiter's entry stays live until the waiter is walked
      for (i = 0; i < WAITERS; i = i + 1) begin
        if (waiter_busy[i] && waiter_linked[i]) assert (u_dut.e_live[waiter_entry[i]]);
      end

      // No second fetch is opened for a key while one can take merges
      assert (!fetch_twice);
    end
  end

  // Fairness for the progress task. lg_fetch takes a request and lg_assemble
  // takes a walked waiter within SINK_BOUND cycles, and the memory lands a
  // fetch within MEM_BOUND cycles of its request. Queue 0 sends no lookup
  // once its abort is raised.
  reg [7:0] rq_wait;
  reg [7:0] wk_wait;
  reg       fetch_due;

  always @(posedge clk) begin
    rq_wait <= (rst_n && rq_valid && !rq_ready) ? rq_wait + 8'd1 : 8'd0;
    wk_wait <= (rst_n && wk_valid && !wk_ready) ? wk_wait + 8'd1 : 8'd0;
  end

  always @(*) begin
    fetch_due = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (fetch_open[i] && fetch_age[i] >= MEM_BOUND - 1) fetch_due = 1'b1;
    end
  end

  always @(*) begin
    if (reset_seen && rst_n && FAIR != 0) begin
      if (rq_wait >= SINK_BOUND - 1) assume (rq_ready);
      if (wk_wait >= SINK_BOUND - 1) assume (wk_ready);
      if (fetch_due) assume (ld_valid && fetch_age[ld_entry] >= MEM_BOUND - 1);
      if (aborted || abort) assume (!lk_valid || lk_queue);
    end
  end

  // Fixed memory latency of the narrow task
  always @(*) begin
    if (reset_seen && rst_n && narrow) begin
      if (fetch_due) assume (ld_valid);
      if (ld_valid) assume (fetch_age[ld_entry] >= MEM_BOUND - 1);
    end
  end

  // Cycles since the abort
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n || !aborted) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
  end

  // Resources of queue 0: its waiters, the entries only it has linked, and
  // its busy flag
  reg queue_held;

  always @(*) begin
    queue_held = track_q_busy[0];
    for (i = 0; i < WAITERS; i = i + 1) begin
      if (waiter_busy[i] && !waiter_queue[i]) queue_held = 1'b1;
    end
    for (i = 0; i < N; i = i + 1) begin
      if (u_dut.e_live[i] && entry_queues[i] == 2'b01) queue_held = 1'b1;
    end
  end

  // Progress
  always @(*) begin
    if (reset_seen && rst_n && FAIR != 0) begin
      for (i = 0; i < WAITERS; i = i + 1) begin
        if (waiter_busy[i]) assert (waiter_age[i] < WALK_BOUND);
      end
      if (aborted && since >= ABORT_BOUND) assert (!queue_held);
    end
  end

  // Entries freed since reset
  reg [N-1:0] entry_freed;

  always @(posedge clk) begin
    if (!rst_n) entry_freed <= {N{1'b0}};
    else if (free) entry_freed[free_entry] <= 1'b1;
  end

  // Reachability. A cover that a task cannot reach is left out of it,
  // because btormc reports a cover whose enable is a constant zero as
  // unreached.
  always @(*) begin
    if (reset_seen && rst_n) cover (wk_take && entry_pending[wk_entry] == 3'd2);
  end

  generate
    if (FAIR != 0) begin : g_abort_cover
      always @(*) begin
        if (reset_seen && rst_n) cover (aborted && since == 4 && queue_held);
      end
    end
    if (NARROW != 0) begin : g_reuse_cover
      always @(*) begin
        if (reset_seen && rst_n) cover (alloc && entry_freed[u_dut.alloc_entry]);
      end
    end
  endgenerate

endmodule
