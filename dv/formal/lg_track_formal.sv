`include "lg_defines.vh"

// Formal harness for lg_track at full size, bounded. One lookup, chosen
// freely, must be walked at most once and from an entry whose fetch was made
// for its key. One entry, also chosen freely, must be walked only after it
// lands and with its own landing chunk, and no entry is fetched twice before
// it lands.
module lg_track_formal (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   inv_valid,
    input wire [`LG_TABLE_W-1:0] inv_table,
    input wire [            1:0] inv_slot_mask,
    input wire                   lk_valid,
    input wire [  `LG_JOB_W-1:0] lk_job,
    input wire [ `LG_LANE_W-1:0] lk_lane,
    input wire                   lk_bank,
    input wire [  `LG_WIN_W-1:0] lk_slot,
    input wire [`LG_TABLE_W-1:0] lk_table,
    input wire                   lk_gen_slot,
    input wire [  `LG_ROW_W-1:0] lk_row,
    input wire [`LG_BEATS_W-1:0] lk_beats,
    input wire                   rq_ready,
    input wire                   ld_valid,
    input wire [`LG_ENTRY_W-1:0] ld_entry,
    input wire                   ld_error,
    input wire [            1:0] ld_resp,
    input wire                   wk_ready,
    input wire                   pick
);

  localparam N = `LG_NUM_ENTRIES;
  localparam KEY_W = `LG_KEY_W;

  wire [ `LG_NUM_QUEUES-1:0] track_q_busy;
  wire                       haz_take_valid;
  wire [    `LG_USLOT_W-1:0] haz_take_slot;
  wire [      `LG_KEY_W-1:0] haz_take_key;
  reg                        dd_valid;
  reg  [    `LG_ENTRY_W-1:0] dd_entry;
  wire [ `LG_NUM_USLOTS-1:0] haz_write_ok;
  wire                       trk_init_done;
  wire                       lk_ready;
  wire                       ul_ready;
  wire                       rq_valid;
  wire [    `LG_ENTRY_W-1:0] rq_entry;
  wire [    `LG_TABLE_W-1:0] rq_table;
  wire                       rq_gen_slot;
  wire [      `LG_ROW_W-1:0] rq_row;
  wire [    `LG_CHUNK_W-1:0] rq_chunk;
  wire [    `LG_BEATS_W-1:0] rq_beats;
  wire                       rq_fill;
  wire [`LG_NUM_ENTRIES-1:0] entry_orphan;
  wire [`LG_NUM_ENTRIES-1:0] entry_nofill;
  wire                       ld_ready;
  wire                       wk_valid;
  wire [   `LG_WAITER_W-1:0] wk_waiter;
  wire [    `LG_ENTRY_W-1:0] wk_entry;
  wire [    `LG_CHUNK_W-1:0] wk_chunk;
  wire                       wk_error;
  wire [                1:0] wk_resp;

  // Updates, hazards and aborts are held off. No context is written, so each
  // job keeps its free initial cache enable for the whole run.
  lg_track u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort_valid   (1'b0),
      .abort_mask    ({`LG_NUM_QUEUES{1'b0}}),
      .abort_active  ({`LG_NUM_QUEUES{1'b0}}),
      .track_q_busy  (track_q_busy),
      .inv_valid     (inv_valid),
      .inv_table     (inv_table),
      .inv_slot_mask (inv_slot_mask),
      .haz_valid     ({`LG_NUM_USLOTS{1'b0}}),
      .haz_key       ({(`LG_NUM_USLOTS * `LG_KEY_W) {1'b0}}),
      .haz_take_valid(haz_take_valid),
      .haz_take_slot (haz_take_slot),
      .haz_take_key  (haz_take_key),
      .haz_write_ok  (haz_write_ok),
      .haz_release_valid(1'b0),
      .haz_release_slot({`LG_USLOT_W{1'b0}}),
      .jctx_valid    (1'b0),
      .jctx_job      ({`LG_JOB_W{1'b0}}),
      .jctx_cache    (1'b0),
      .job_valid     ({`LG_NUM_JOBS{1'b1}}),
      .trk_init_done (trk_init_done),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_job        (lk_job),
      .lk_lane       (lk_lane),
      .lk_bank       (lk_bank),
      .lk_slot       (lk_slot),
      .lk_table      (lk_table),
      .lk_gen_slot   (lk_gen_slot),
      .lk_row        (lk_row),
      .lk_beats      (lk_beats),
      .ul_valid      (1'b0),
      .ul_ready      (ul_ready),
      .ul_slot       ({`LG_USLOT_W{1'b0}}),
      .ul_job        ({`LG_JOB_W{1'b0}}),
      .ul_table      ({`LG_TABLE_W{1'b0}}),
      .ul_gen_slot   (1'b0),
      .ul_row        ({`LG_ROW_W{1'b0}}),
      .ul_beats      ({`LG_BEATS_W{1'b0}}),
      .rq_valid      (rq_valid),
      .rq_ready      (rq_ready),
      .rq_entry      (rq_entry),
      .rq_table      (rq_table),
      .rq_gen_slot   (rq_gen_slot),
      .rq_row        (rq_row),
      .rq_chunk      (rq_chunk),
      .rq_beats      (rq_beats),
      .rq_fill       (rq_fill),
      .entry_orphan  (entry_orphan),
      .entry_nofill  (entry_nofill),
      .ld_valid      (ld_valid),
      .ld_entry      (ld_entry),
      .ld_error      (ld_error),
      .ld_resp       (ld_resp),
      .ld_ready      (ld_ready),
      .wk_valid      (wk_valid),
      .wk_ready      (wk_ready),
      .wk_waiter     (wk_waiter),
      .wk_entry      (wk_entry),
      .wk_chunk      (wk_chunk),
      .wk_error      (wk_error),
      .wk_resp       (wk_resp),
      .dd_valid      (dd_valid),
      .dd_entry      (dd_entry)
  );

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Nothing is taken in a reset cycle, because lg_top forces every valid
  // and ready low then
  wire                    lk_take = rst_n && lk_valid && lk_ready;
  wire                    rq_take = rst_n && rq_valid && rq_ready;
  wire                    ld_take = rst_n && ld_valid && ld_ready;
  wire                    wk_take = rst_n && wk_valid && wk_ready;
  wire [`LG_WAITER_W-1:0] lk_waiter = {1'b0, lk_lane, lk_bank, lk_slot};
  wire [       KEY_W-1:0] lk_key = {lk_table, lk_gen_slot, lk_row};
  wire [       KEY_W-1:0] rq_key = {rq_table, rq_gen_slot, rq_row};

  // Followed key and entry, fixed for the run
  reg  [       KEY_W-1:0] trk_key;
  reg  [ `LG_ENTRY_W-1:0] trk_entry;

  always @(posedge clk) begin
    trk_key   <= trk_key;
    trk_entry <= trk_entry;
  end

  // Each walked waiter is delivered in the next cycle, which frees entries
  // as early as lg_assemble can
  always @(posedge clk) begin
    dd_valid <= rst_n && wk_valid && wk_ready;
    dd_entry <= wk_entry;
  end

  // Entry model: fetches not yet landed and whether the last fetch was for
  // the followed key
  reg [          N-1:0] fetch_open;
  reg [          N-1:0] fetch_is_key;
  reg [         1023:0] waiter_busy;
  reg                   entry_landed;
  reg                   entry_error;
  reg [`LG_CHUNK_W-1:0] entry_chunk;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_open   <= {N{1'b0}};
      waiter_busy  <= 1024'd0;
      entry_landed <= 1'b0;
    end else begin
      if (rq_take) begin
        fetch_open[rq_entry]   <= 1'b1;
        fetch_is_key[rq_entry] <= (rq_key == trk_key);
      end
      if (ld_take) fetch_open[ld_entry] <= 1'b0;
      if (rq_take && rq_entry == trk_entry) begin
        entry_landed <= 1'b0;
        entry_chunk  <= rq_chunk;
      end
      if (ld_take && ld_entry == trk_entry) begin
        entry_landed <= 1'b1;
        entry_error  <= ld_error;
      end
      if (lk_take) waiter_busy[lk_waiter[9:0]] <= 1'b1;
      if (wk_take && !wk_waiter[10]) waiter_busy[wk_waiter[9:0]] <= 1'b0;
    end
  end

  // What lg_fetch and lg_index promise. A landing names an entry whose
  // fetch has been requested and not yet landed, and a window slot is not
  // looked up again before it has been walked. Rows span 1 to 65 beats. To
  // keep the depth affordable, rows are below 64, which still reaches every
  // bucket through the table and slot bits of the hash.
  always @(*) begin
    if (reset_seen && rst_n) begin
      if (ld_valid) assume (fetch_open[ld_entry]);
      if (lk_valid) begin
        assume (!waiter_busy[lk_waiter[9:0]]);
        assume (lk_beats >= 1 && lk_beats <= 65);
        assume (lk_row < 64);
      end
    end
  end

  // The followed lookup
  reg                    trk_active;
  reg                    trk_walked;
  reg [`LG_WAITER_W-1:0] trk_waiter;

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_active <= 1'b0;
      trk_walked <= 1'b0;
    end else begin
      if (!trk_active && lk_take && pick && lk_key == trk_key) begin
        trk_active <= 1'b1;
        trk_waiter <= lk_waiter;
      end
      if (trk_active && wk_take && wk_waiter == trk_waiter) trk_walked <= 1'b1;
    end
  end

  // Its window slot is not reused, so a second walk would be a duplicate
  always @(*) begin
    if (reset_seen && rst_n && trk_active && lk_valid) assume (lk_waiter != trk_waiter);
  end

  wire trk_walk_now = trk_active && wk_take && (wk_waiter == trk_waiter);

  // Properties
  always @(*) begin
    if (reset_seen) begin
      // A fetch is requested once per allocation
      if (rq_take) assert (!fetch_open[rq_entry]);

      // The followed entry is walked only after it lands
      if (wk_take && wk_entry == trk_entry) begin
        assert (entry_landed);
        assert (wk_chunk == entry_chunk);
        assert (wk_error == entry_error);
      end

      // The followed lookup is walked once, from a fetch of its own key
      if (trk_walk_now) begin
        assert (!trk_walked);
        assert (fetch_is_key[wk_entry]);
      end
    end
  end

  // Reachability within the bounded depth: two lookups of the followed key
  // and a fetch of that key
  reg [1:0] key_lookups;

  always @(posedge clk) begin
    if (!rst_n) key_lookups <= 0;
    else if (lk_take && lk_key == trk_key && key_lookups != 2'd3) key_lookups <= key_lookups + 1'b1;
  end

  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (key_lookups == 2 && rq_take && rq_key == trk_key);
    end
  end

endmodule
