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
    return text;
  endfunction

endmodule
