`include "lg_defines.vh"

// Pools inside the engine, read by name once the testbench has seen it idle
module lg_pool_chk #(
    parameter int NUM_NODES     = 256,
    parameter int NUM_IDS       = 64,
    parameter int ID_COUNT_W    = 9,
    parameter int NUM_BLOCKS    = 32,
    parameter int LANE_BLOCKS   = 16,
    parameter int STAGE_ENTRIES = 16
) (
    input logic [`LG_NUM_ENTRIES-1:0] track_live,
    input logic [      `LG_CHUNK_W:0] free_chunks,
    input logic [      NUM_NODES-1:0] port0_node_free,
    input logic [      NUM_NODES-1:0] port1_node_free,
    input logic [     ID_COUNT_W-1:0] port0_id_count [NUM_IDS],
    input logic [     ID_COUNT_W-1:0] port1_id_count [NUM_IDS],
    input logic [     NUM_BLOCKS-1:0] index_free,
    input logic [     NUM_BLOCKS-1:0] weight_free,
    input logic [  STAGE_ENTRIES-1:0] stage_valid,
    input logic [ `LG_NUM_QUEUES-1:0] track_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] fetch_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] index_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] assemble_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] reduce_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] output_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] update_q_busy,
    input logic [ `LG_NUM_QUEUES-1:0] queue_q_busy,
    input logic [ `LG_NUM_USLOTS-1:0] hazard_valid,
    input logic [   `LG_NUM_JOBS-1:0] job_busy,
    input logic [`LG_NUM_LANES*2-1:0] lane_bank_idle
);

  // Pools of the optional units
  localparam int CACHE_LINES = `LG_CACHE_SETS * `LG_CACHE_WAYS;
  localparam int UPDATE_CONTEXTS = 4;

  logic [    CACHE_LINES-1:0] cache_pending;
  logic [`LG_NUM_ENTRIES-1:0] fill_active;
  logic [                5:0] validate_count;
  logic [ `LG_NUM_USLOTS-1:0] slot_busy;
  logic [ `LG_NUM_USLOTS-1:0] slot_taken;
  logic [ `LG_NUM_USLOTS-1:0] slot_released;
  logic [UPDATE_CONTEXTS-1:0] context_active;
  logic [  `LG_NUM_LANES-1:0] index_lane_busy;

  // Bag lanes of lg_index
  assign index_lane_busy = u_index.lane_busy;

  // These names resolve upward into lg_top, and only in a build that has the
  // unit, so each read sits in a generate branch that the build's define picks
  if (`LG_HAS_CACHE) begin : g_cache_pools
    assign cache_pending  = g_cache.u_cache.pending_reg;
    assign fill_active    = g_cache.u_cache.u_fill.active_reg;
    assign validate_count = g_cache.u_cache.u_fill.vq_count_reg;
  end else begin : g_no_cache_pools
    assign cache_pending  = '0;
    assign fill_active    = '0;
    assign validate_count = '0;
  end

  if (`LG_HAS_UPDATE) begin : g_update_pools
    assign slot_busy      = g_update.u_update.u_ctl.u_slots.busy_reg;
    assign slot_taken     = g_update.u_update.u_ctl.u_slots.taken_reg;
    assign slot_released  = g_update.u_update.u_ctl.u_slots.released_reg;
    assign context_active = g_update.u_update.u_ctl.u_jobs.active_reg;
  end else begin : g_no_update_pools
    assign slot_busy      = '0;
    assign slot_taken     = '0;
    assign slot_released  = '0;
    assign context_active = '0;
  end

  // Tracker waiters, walks and waiter chunks
  localparam int WAITER_COUNT_W = 10;

  logic [`LG_NUM_ENTRIES*WAITER_COUNT_W-1:0] waiter_count;
  logic [                `LG_NUM_ENTRIES-1:0] walk_pending;
  logic [                `LG_NUM_ENTRIES-1:0] wake_pending;
  logic                                       walk_active;
  logic [                 `LG_NUM_CHUNKS-1:0] chunk_run_done;

  assign waiter_count   = u_track.u_entries.count;
  assign walk_pending   = u_track.u_entries.walk_pending;
  assign wake_pending   = u_track.u_entries.wake_pending;
  assign walk_active    = u_track.u_walk.active_reg;
  assign chunk_run_done = u_track.u_ring.run_done_reg;

  // Window lanes, landing and delivery of lg_assemble
  logic [  `LG_NUM_LANES-1:0] window_lane_busy;
  logic [`LG_NUM_ENTRIES-1:0] land_pending;
  logic                       land_staged;
  logic                       land_loaded;
  logic                       deliver_busy;

  for (genvar lane = 0; lane < `LG_NUM_LANES; lane++) begin : g_window_lane
    assign window_lane_busy[lane] = u_assemble.u_window.g_lane[lane].lane_busy;
  end
  assign land_pending = u_assemble.u_land.pending_reg;
  assign land_staged  = |u_assemble.u_land.stage_valid_reg;
  assign land_loaded  = u_assemble.u_land.ld_valid_reg;
  assign deliver_busy = |u_assemble.u_deliver.ctx_valid_reg;

  // Bag lanes of lg_reduce
  localparam logic [2:0] READOUT_IDLE = 3'd0;

  logic [`LG_NUM_LANES-1:0] reduce_active;
  logic [`LG_NUM_LANES-1:0] reduce_closing;
  logic [`LG_NUM_LANES-1:0] reduce_done;
  logic [`LG_NUM_LANES-1:0] reduce_recip_need;
  logic                     reduce_pipe_busy;
  logic                     reduce_recip_active;
  logic [              2:0] readout_state;

  assign reduce_active       = u_reduce.lane_active_reg;
  assign reduce_closing      = u_reduce.lane_closing_reg;
  assign reduce_done         = u_reduce.lane_done_reg;
  assign reduce_recip_need   = u_reduce.recip_need_reg;
  assign reduce_pipe_busy    = |u_reduce.stage_valid_reg;
  assign reduce_recip_active = u_reduce.recip_active_reg;
  assign readout_state       = u_reduce.u_readout.state_reg;

  // Job slots, aborts and completion records of lg_queue
  logic [  `LG_NUM_JOBS-1:0] job_inflight;
  logic [  `LG_NUM_JOBS-1:0] job_update_wait;
  logic [  `LG_NUM_JOBS-1:0] job_update_run;
  logic [`LG_NUM_QUEUES-1:0] abort_pending;
  logic [`LG_NUM_QUEUES-1:0] unstage_pending;
  logic [`LG_NUM_QUEUES-1:0] record_reserved;
  logic [              15:0] record_outstanding;

  for (genvar job = 0; job < `LG_NUM_JOBS; job++) begin : g_job
    assign job_inflight[job] = u_queue.u_jobs.inflight_reg[job] != '0;
  end
  for (genvar queue = 0; queue < `LG_NUM_QUEUES; queue++) begin : g_queue
    assign record_reserved[queue] = u_queue.u_cmpl.reserved_reg[queue] != '0;
  end
  assign job_update_wait    = u_queue.u_jobs.update_wait_reg;
  assign job_update_run     = u_queue.u_jobs.update_run_reg;
  assign abort_pending      = u_queue.abort_pending_reg;
  assign unstage_pending    = u_queue.unstage_pending_reg;
  assign record_outstanding = 16'(u_queue.u_cmpl.outstanding_reg);

  // Generation reference counts and retiring tables
  localparam int TABLE_SLOTS = 2 * `LG_NUM_TABLES;

  logic [TABLE_SLOTS*`LG_REFCNT_W-1:0] reference_count;
  logic [          `LG_NUM_TABLES-1:0] table_retiring;

  assign reference_count = u_regs.tbl_refcnt;
  assign table_retiring  = u_reconf.retiring_reg;

  function automatic string first_line(input logic [CACHE_LINES-1:0] lines);
    for (int line = 0; line < CACHE_LINES; line++) begin
      if (lines[line] !== 1'b0)
        return $sformatf("set %0d way %0d", line / `LG_CACHE_WAYS, line % `LG_CACHE_WAYS);
    end
    return "";
  endfunction

  function automatic string id_counts(input logic [ID_COUNT_W-1:0] count[NUM_IDS]);
    string text;
    text = "";
    for (int id = 0; id < NUM_IDS; id++) begin
      if (count[id] !== '0) text = {text, $sformatf(" ID %0d: %0d", id, count[id])};
    end
    return text;
  endfunction

  function automatic string busy(input string name, input logic [`LG_NUM_QUEUES-1:0] value);
    if (value === '0) return "";
    return $sformatf("%s = %04h; ", name, value);
  endfunction

  function automatic string waiter_counts();
    string text;
    int    shown;
    text  = "";
    shown = 0;
    for (int entry = 0; entry < `LG_NUM_ENTRIES; entry++) begin
      if (waiter_count[entry*WAITER_COUNT_W+:WAITER_COUNT_W] !== '0 && shown < 4) begin
        text = {text, $sformatf(" entry %0d: %0d", entry,
                                waiter_count[entry*WAITER_COUNT_W+:WAITER_COUNT_W])};
        shown++;
      end
    end
    return text;
  endfunction

  function automatic string reference_counts();
    string text;
    int    shown;
    text  = "";
    shown = 0;
    for (int slot = 0; slot < TABLE_SLOTS; slot++) begin
      if (reference_count[slot*`LG_REFCNT_W+:`LG_REFCNT_W] !== '0 && shown < 4) begin
        text = {text, $sformatf(" table %0d slot %0d: %0d", slot / 2, slot % 2,
                                reference_count[slot*`LG_REFCNT_W+:`LG_REFCNT_W])};
        shown++;
      end
    end
    return text;
  endfunction

  // Every pool that is not at its idle value, with the value seen, or an
  // empty string. X counts as not idle.
  function automatic string idle_faults();
    string text;
    string ids;
    text = "";

    if (track_live !== '0)
      text = {text, $sformatf("u_track.e_live has %0d entries live (%0h); ",
                              $countones(track_live), track_live)};
    if (free_chunks !== (`LG_CHUNK_W + 1)'(`LG_NUM_CHUNKS))
      text = {text, $sformatf("u_track.free_chunks = %0d, not %0d; ", free_chunks,
                              `LG_NUM_CHUNKS)};

    if (port0_node_free !== '1)
      text = {text, $sformatf("u_fetch.u_port0.node_free_reg has %0d of %0d nodes taken (%0h); ",
                              NUM_NODES - $countones(port0_node_free), NUM_NODES,
                              port0_node_free)};
    if (port1_node_free !== '1)
      text = {text, $sformatf("u_fetch.u_port1.node_free_reg has %0d of %0d nodes taken (%0h); ",
                              NUM_NODES - $countones(port1_node_free), NUM_NODES,
                              port1_node_free)};
    ids = id_counts(port0_id_count);
    if (ids != "") text = {text, "u_fetch.u_port0.id_count_reg not zero:", ids, "; "};
    ids = id_counts(port1_id_count);
    if (ids != "") text = {text, "u_fetch.u_port1.id_count_reg not zero:", ids, "; "};

    // Lanes keep their own blocks, so only the count of free ones is fixed
    if ($isunknown(index_free) || $countones(index_free) != NUM_BLOCKS - LANE_BLOCKS)
      text = {text, $sformatf("u_index.ifree_reg = %08h, %0d free, not %0d; ", index_free,
                              $countones(index_free), NUM_BLOCKS - LANE_BLOCKS)};
    if ($isunknown(weight_free) || $countones(weight_free) != NUM_BLOCKS - LANE_BLOCKS)
      text = {text, $sformatf("u_index.wfree_reg = %08h, %0d free, not %0d; ", weight_free,
                              $countones(weight_free), NUM_BLOCKS - LANE_BLOCKS)};
    if (stage_valid !== '0)
      text = {text, $sformatf("u_index.u_stage.valid_reg = %04h; ", stage_valid)};

    text = {text, busy("queue_q_busy", queue_q_busy), busy("track_q_busy", track_q_busy),
            busy("fetch_q_busy", fetch_q_busy),
            busy("index_q_busy", index_q_busy), busy("assemble_q_busy", assemble_q_busy),
            busy("reduce_q_busy", reduce_q_busy), busy("output_q_busy", output_q_busy),
            busy("update_q_busy", update_q_busy)};

    // Hazards, job slots and lane banks
    if (hazard_valid !== '0)
      text = {text, $sformatf("haz_valid = %02h, %0d write hazards held; ", hazard_valid,
                              $countones(hazard_valid))};
    if (job_busy !== '0)
      text = {text, $sformatf("q_job_busy = %08h, %0d job slots taken; ", job_busy,
                              $countones(job_busy))};

    // Row cache fills
    if (`LG_HAS_CACHE) begin
      if (cache_pending !== '0)
        text = {text, $sformatf("u_cache.pending_reg has %0d ways fill-pending, the first at %s; ",
                                $countones(cache_pending), first_line(cache_pending))};
      if (fill_active !== '0)
        text = {text, $sformatf("u_cache.u_fill.active_reg has %0d entries filling (%0h); ",
                                $countones(fill_active), fill_active)};
      if (validate_count !== '0)
        text = {text, $sformatf("u_cache.u_fill.vq_count_reg = %0d validate records queued; ",
                                validate_count)};
    end

    // Update slots, their hazards and job contexts
    if (`LG_HAS_UPDATE) begin
      if (slot_busy !== '0)
        text = {text, $sformatf("u_update.u_ctl.u_slots.busy_reg = %02h, %0d update slots taken; ",
                                slot_busy, $countones(slot_busy))};
      if ((slot_taken & ~slot_released) !== '0)
        text = {text, $sformatf("update slots %02h took a write hazard and never released it; ",
                                slot_taken & ~slot_released)};
      if (context_active !== '0)
        text = {text, $sformatf("u_update.u_ctl.u_jobs.active_reg = %0h, %0d job contexts taken; ",
                                context_active, $countones(context_active))};
    end

    if (index_lane_busy !== '0)
      text = {text, $sformatf("u_index.lane_busy = %02h, %0d bag lanes still hold a bag; ",
                              index_lane_busy, $countones(index_lane_busy))};

    // Bit lane * 2 + bank
    if (lane_bank_idle !== '1)
      text = {text, $sformatf("lane_bank_idle = %04h, waiters outstanding in %0d banks; ",
                              lane_bank_idle, 2 * `LG_NUM_LANES - $countones(lane_bank_idle))};

    // Tracker waiters, walks and waiter chunks
    ids = waiter_counts();
    if (ids != "") text = {text, "u_track.u_entries.count has waiters left:", ids, "; "};
    if (walk_pending !== '0 || wake_pending !== '0)
      text = {text, $sformatf("u_track.u_entries has %0d walks and %0d wakes pending; ",
                              $countones(walk_pending), $countones(wake_pending))};
    if (walk_active !== 1'b0) text = {text, "u_track.u_walk.active_reg still set; "};
    if (chunk_run_done !== '0)
      text = {text, $sformatf("u_track.u_ring.run_done_reg has %0d chunks released out of order; ",
                              $countones(chunk_run_done))};

    // Window lanes, landing and delivery
    if (window_lane_busy !== '0)
      text = {text, $sformatf("u_assemble.u_window lane_busy = %02h, window slots still held; ",
                              window_lane_busy)};
    if (land_pending !== '0)
      text = {text, $sformatf("u_assemble.u_land.pending_reg has %0d entries with beats to land; ",
                              $countones(land_pending))};
    if (land_staged !== 1'b0 || land_loaded !== 1'b0)
      text = {text, "u_assemble.u_land still holds a landed entry to report; "};
    if (deliver_busy !== 1'b0)
      text = {text, "u_assemble.u_deliver.ctx_valid_reg still holds a delivery; "};

    // Reduction lanes
    if (reduce_active !== '0 || reduce_closing !== '0 || reduce_done !== '0)
      text = {text, $sformatf("u_reduce lanes active %02h, closing %02h, done %02h; ",
                              reduce_active, reduce_closing, reduce_done)};
    if (reduce_recip_need !== '0 || reduce_recip_active !== 1'b0)
      text = {text, $sformatf("u_reduce MEAN reciprocals outstanding (%02h); ", reduce_recip_need)};
    if (reduce_pipe_busy !== 1'b0) text = {text, "u_reduce.stage_valid_reg not clear; "};
    if (readout_state !== READOUT_IDLE)
      text = {text, $sformatf("u_reduce.u_readout.state_reg = %0d, not idle; ", readout_state)};

    // Job slots and completion records
    if (job_inflight !== '0)
      text = {text, $sformatf("u_queue.u_jobs.inflight_reg not zero in job slots %08h; ",
                              job_inflight)};
    if (job_update_wait !== '0 || job_update_run !== '0)
      text = {text, $sformatf("u_queue.u_jobs update jobs waiting %08h, running %08h; ",
                              job_update_wait, job_update_run)};
    if (abort_pending !== '0 || unstage_pending !== '0)
      text = {text, $sformatf("u_queue aborts pending %04h, unstages pending %04h; ",
                              abort_pending, unstage_pending)};
    if (record_reserved !== '0)
      text = {text, $sformatf("u_queue.u_cmpl.reserved_reg holds record slots in queues %04h; ",
                              record_reserved)};
    if (record_outstanding !== '0)
      text = {text, $sformatf("u_queue.u_cmpl.outstanding_reg = %0d record writes; ",
                              record_outstanding)};

    // Generations
    ids = reference_counts();
    if (ids != "") text = {text, "u_regs.tbl_refcnt not zero:", ids, "; "};
    if (table_retiring !== '0)
      text = {text, $sformatf("u_reconf.retiring_reg = %016h, generations never retired; ",
                              table_retiring)};
    return text;
  endfunction

endmodule
