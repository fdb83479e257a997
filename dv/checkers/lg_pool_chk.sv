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

    // Bit lane * 2 + bank
    if (lane_bank_idle !== '1)
      text = {text, $sformatf("lane_bank_idle = %04h, waiters outstanding in %0d banks; ",
                              lane_bank_idle, 2 * `LG_NUM_LANES - $countones(lane_bank_idle))};
    return text;
  endfunction

endmodule
