`include "lg_defines.vh"

// Whole lg_update unit testbench, playing lg_queue, lg_fetch, lg_track,
// lg_assemble, lg_convert, lg_cache, lg_reconf and lg_output from batches
// written by gen_update_ctl.py.
module tb_update_ctl;

  localparam int SLOTS = `LG_NUM_USLOTS;
  localparam int JOBS = `LG_NUM_JOBS;
  localparam int QUEUES = `LG_NUM_QUEUES;
  localparam int MAX_READS = 64;
  localparam int CONTEXTS = 4;
  // Cycles from the offer of a job of an aborting queue to its completion
  localparam int HELD_DONE_MAX = 4;
  // Cycles an abort may take when nothing of its queue is in flight
  localparam int HELD_ABORT_MAX = 1000;
  // Cycles in a row that an update chunk may wait at cv_* once its slot
  // shows uslot_ready: four words of a chunk and a few cycles in which
  // gradient beats hold the result banks
  localparam int CHUNK_WAIT_MAX = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;
  int seed;
  int max_cycles;
  string vectors;

  always #5 clk = ~clk;

  // Unit ports
  logic                                 abort_valid;
  logic [              `LG_QUEUE_W-1:0] abort_queue;
  wire  [           `LG_NUM_QUEUES-1:0] abort_mask = `LG_NUM_QUEUES'(1) << abort_queue;
  logic [           `LG_NUM_QUEUES-1:0] abort_active;
  wire  [           `LG_NUM_QUEUES-1:0] update_q_busy;
  logic [           `LG_NUM_USLOTS-1:0] haz_valid;
  logic [ `LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key;
  logic                                 haz_take_valid;
  logic [              `LG_USLOT_W-1:0] haz_take_slot;
  logic [                `LG_KEY_W-1:0] haz_take_key;
  logic [           `LG_NUM_USLOTS-1:0] haz_write_ok;
  wire                                  haz_release_valid;
  wire  [              `LG_USLOT_W-1:0] haz_release_slot;
  logic                                 jctx_valid;
  logic [                `LG_JOB_W-1:0] jctx_job;
  logic [                 `LG_XU_W-1:0] jctx_info;
  logic [             `LG_NUM_JOBS-1:0] job_valid;
  wire                                  upd_present;
  logic                                 ujob_valid;
  wire                                  ujob_ready;
  logic [                `LG_JOB_W-1:0] ujob_job;
  wire                                  ujob_done_valid;
  wire  [                `LG_JOB_W-1:0] ujob_done_job;
  wire  [                          7:0] ujob_done_status;
  wire  [          `LG_UPD_COUNT_W-1:0] ujob_done_count;
  wire  [          `LG_UPD_COUNT_W-1:0] ujob_done_errors;
  wire                                  su_req_valid;
  logic                                 su_req_ready;
  wire  [               `LG_ADDR_W-1:0] su_req_addr;
  wire  [              `LG_BEATS_W-1:0] su_req_beats;
  wire  [             `LG_SR_TAG_W-1:0] su_req_tag;
  wire  [              `LG_QUEUE_W-1:0] su_req_queue;
  logic                                 sr_valid;
  logic [          `LG_SR_CLIENT_W-1:0] sr_client;
  logic [             `LG_SR_TAG_W-1:0] sr_tag;
  logic [               `LG_DATA_W-1:0] sr_data;
  logic [                          1:0] sr_resp;
  logic                                 sr_last;
  wire                                  ul_valid;
  logic                                 ul_ready;
  wire  [              `LG_USLOT_W-1:0] ul_slot;
  wire  [                `LG_JOB_W-1:0] ul_job;
  wire  [              `LG_TABLE_W-1:0] ul_table;
  wire                                  ul_gen_slot;
  wire  [                `LG_ROW_W-1:0] ul_row;
  wire  [              `LG_BEATS_W-1:0] ul_beats;
  logic                                 cv_valid;
  logic [               `LG_LANE_W-1:0] cv_lane;
  logic [                `LG_JOB_W-1:0] cv_job;
  logic                                 cv_update;
  logic [              `LG_USLOT_W-1:0] cv_uslot;
  logic [              `LG_GROUP_W-1:0] cv_group;
  logic [                `LG_LANES-1:0] cv_mask;
  logic                                 cv_first;
  logic                                 cv_last;
  logic [          `LG_LANE_DATA_W-1:0] cv_data;
  logic [                         31:0] cv_weight;
  logic                                 cv_end;
  logic [             `LG_BAGLEN_W-1:0] cv_count;
  logic [                 `LG_EC_W-1:0] cv_cause;
  logic [                          1:0] cv_resp;
  logic [                `LG_POS_W-1:0] cv_pos;
  wire                                  cv_ready_update;
  wire                                  uw_valid;
  logic                                 uw_ready;
  wire  [               `LG_ADDR_W-1:0] uw_addr;
  wire  [              `LG_BEATS_W-1:0] uw_beats;
  wire  [               `LG_DATA_W-1:0] uw_data;
  wire  [               `LG_STRB_W-1:0] uw_strb;
  wire                                  uw_last;
  logic                                 uw_done_valid;
  logic [                          1:0] uw_done_resp;
  wire                                  uinv_valid;
  logic                                 uinv_ready;
  wire  [              `LG_TABLE_W-1:0] uinv_table;
  wire                                  uinv_slot;
  wire  [                `LG_ROW_W-1:0] uinv_row;
  wire                                  ue_valid;
  logic                                 ue_ready;
  wire  [                `LG_JOB_W-1:0] ue_job;
  wire  [                `LG_POS_W-1:0] ue_pos;
  wire  [                 `LG_EC_W-1:0] ue_cause;
  wire  [                          1:0] ue_resp;
  logic                                 ue_done_valid;
  logic [                          1:0] ue_done_resp;
  wire  [                    SLOTS-1:0] uslot_ready;

  lg_update dut (.*);

  bind lg_update_ctl lg_update_chk u_update_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc            (alloc),
      .alloc_slot       (slot_pick),
      .alloc_key        (ix_key),
      .sd_start_valid   (sd_start_valid),
      .sd_start_slot    (sd_start_slot),
      .haz_take_valid   (haz_take_valid),
      .haz_take_slot    (haz_take_slot),
      .haz_write_ok     (haz_write_ok),
      .haz_release_valid(haz_release_valid),
      .haz_release_slot (haz_release_slot),
      .ul_valid         (ul_valid),
      .ul_ready         (ul_ready),
      .ul_slot          (ul_slot),
      .ul_job           (ul_job),
      .ul_table         (ul_table),
      .ul_gen_slot      (ul_gen_slot),
      .ul_row           (ul_row),
      .ul_beats         (ul_beats),
      .su_req_valid     (su_req_valid),
      .su_req_ready     (su_req_ready),
      .su_req_addr      (su_req_addr),
      .su_req_beats     (su_req_beats),
      .su_req_tag       (su_req_tag),
      .uinv_valid       (uinv_valid),
      .uinv_ready       (uinv_ready),
      .uinv_table       (uinv_table),
      .uinv_slot        (uinv_slot),
      .uinv_row         (uinv_row),
      .ue_valid         (ue_valid),
      .ue_ready         (ue_ready),
      .ue_job           (ue_job),
      .ue_pos           (ue_pos),
      .ue_cause         (ue_cause),
      .uw_valid         (uw_valid),
      .uw_ready         (uw_ready),
      .uw_addr          (uw_addr),
      .uw_beats         (uw_beats),
      .uw_last          (uw_last),
      .sd_write_valid   (sd_write_valid),
      .sd_write_ready   (sd_write_ready),
      .sd_write_slot    (sd_write_slot),
      .dw_valid         (dw_valid),
      .dw_ready         (dw_ready),
      .dw_last          (dw_last),
      .sd_cancel_valid  (sd_cancel_valid),
      .sd_cancel_slot   (sd_cancel_slot),
      .cv_valid         (cv_valid),
      .cv_update        (cv_update),
      .cv_ready_update  (cv_ready_update),
      .cv_uslot         (cv_uslot),
      .cv_last          (cv_last),
      .cv_end           (cv_end),
      .sent_valid       (sent_valid),
      .sent_slot        (sent_slot),
      .sent_final       (sent_final),
      .bdone_valid      (bdone_valid),
      .bdone_slot       (bdone_slot),
      .ujob_done_valid  (ujob_done_valid),
      .ujob_done_count  (ujob_done_count),
      .ujob_done_errors (ujob_done_errors)
  );

  bind lg_update_data lg_update_data_chk u_data_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .sd_start_valid     (sd_start_valid),
      .sd_start_slot      (sd_start_slot),
      .sd_start_row_offset(sd_start_row_offset),
      .sd_cancel_valid    (sd_cancel_valid),
      .sd_cancel_slot     (sd_cancel_slot),
      .ds_step_valid      (ds_step_valid),
      .ds_step_slot       (ds_step_slot),
      .ds_done_valid      (ds_done_valid),
      .ds_done_slot       (ds_done_slot),
      .cv_valid           (cv_valid),
      .cv_update          (cv_update),
      .cv_end             (cv_end),
      .cv_ready_update    (cv_ready_update),
      .sd_write_valid     (sd_write_valid),
      .sd_write_ready     (sd_write_ready),
      .sd_write_slot      (sd_write_slot),
      .dw_valid           (dw_valid),
      .dw_ready           (dw_ready),
      .dw_data            (dw_data),
      .dw_strb            (dw_strb),
      .dw_last            (dw_last)
  );

  // ------------------------------------------------------------------
  // Batch contents

  typedef logic [`LG_DATA_W-1:0] line_t;

  line_t mem[longint];
  line_t expect_line[longint];
  int read_error[longint];
  int write_error[longint];

  string batch_name;
  int wm_max;
  int row_latency;
  int need_full;

  int n_jobs;
  int j_slot[JOBS];
  int j_table[JOBS];
  int j_gen[JOBS];
  int j_opt[JOBS];
  int j_oob[JOBS];
  int j_idx64[JOBS];
  logic [63:0] j_pad[JOBS];
  int j_count[JOBS];
  longint j_idx_base[JOBS];
  longint j_grad_base[JOBS];
  longint j_state_base[JOBS];
  longint j_tbl_base[JOBS];
  longint j_rows[JOBS];
  int j_dim[JOBS];
  int j_fmt[JOBS];
  longint j_stride[JOBS];
  logic [31:0] j_lr[JOBS];
  logic [31:0] j_eps[JOBS];
  int j_abort[JOBS];
  int j_abort_count[JOBS];

  // Expected completion per job slot
  bit d_expected[JOBS];
  int d_status[JOBS];
  int d_count[JOBS];
  int d_errors[JOBS];
  bit d_seen[JOBS];
  bit job_done[JOBS];
  int d_seen_count[JOBS];
  int d_seen_errors[JOBS];
  int d_seen_status[JOBS];

  // Expected error records by {job, position}: legal cause and response pairs
  int rec_legal[longint][$];
  bit rec_seen[longint];
  int records_of_job[JOBS];

  // Indices of an aborted job: the row and state before and after
  longint ab_row_addr[longint];
  int ab_row_bytes[longint];
  line_t ab_row_before[longint];
  line_t ab_row_after[longint];
  longint ab_state_addr[longint];
  logic [31:0] ab_state_before[longint];
  logic [31:0] ab_state_after[longint];

  function automatic longint rec_key(int job, longint position);
    return (longint'(job) << 40) | position;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, batch_name, text);
  endtask

  int fd;

  function automatic bit read_batch();
    string token;
    int code;
    longint address;
    line_t data;
    int resp;
    int job;
    int n;
    longint position;
    line_t row_old;
    line_t row_new;
    longint state_at;
    logic [31:0] state_before;
    logic [31:0] state_after;
    mem.delete();
    expect_line.delete();
    read_error.delete();
    write_error.delete();
    rec_legal.delete();
    rec_seen.delete();
    ab_row_addr.delete();
    n_jobs = 0;
    for (int i = 0; i < JOBS; i++) begin
      d_expected[i] = 0;
      d_seen[i] = 0;
      records_of_job[i] = 0;
    end
    code = $fscanf(fd, "%s", token);
    if (code != 1) return 0;
    if (token != "batch") $fatal(1, "case file: expected batch, got %s", token);
    code = $fscanf(fd, "%s %d %d %d", batch_name, wm_max, row_latency, need_full);
    forever begin
      code = $fscanf(fd, "%s", token);
      if (code != 1) $fatal(1, "case file ends inside a batch");
      if (token == "end") return 1;
      if (token == "job") begin
        int i = n_jobs;
        n_jobs++;
        code = $fscanf(fd, "%d %d %d %d %d %d %h %d %h %h %h %h %d %d %d %d %h %h %d %d", j_slot[i],
                       j_table[i], j_gen[i], j_opt[i], j_oob[i], j_idx64[i], j_pad[i], j_count[i],
                       j_idx_base[i], j_grad_base[i], j_state_base[i], j_tbl_base[i], j_rows[i],
                       j_dim[i], j_fmt[i], j_stride[i], j_lr[i], j_eps[i], j_abort[i], j_abort_count[i]);
        if (code != 20) $fatal(1, "case file: bad job line");
      end else if (token == "m" || token == "x") begin
        code = $fscanf(fd, "%h %h", address, data);
        if (token == "m") mem[address] = data;
        else expect_line[address] = data;
      end else if (token == "rerr" || token == "werr") begin
        code = $fscanf(fd, "%h %d", address, resp);
        if (token == "rerr") read_error[address] = resp;
        else write_error[address] = resp;
      end else if (token == "done") begin
        code = $fscanf(fd, "%d", job);
        d_expected[job] = 1;
        code = $fscanf(fd, "%d %d %d", d_status[job], d_count[job], d_errors[job]);
      end else if (token == "rec") begin
        code = $fscanf(fd, "%d %d %d", job, position, n);
        for (int k = 0; k < n; k++) begin
          int cause;
          code = $fscanf(fd, "%d %d", cause, resp);
          rec_legal[rec_key(job, position)].push_back(cause * 4 + resp);
        end
      end else if (token == "ab") begin
        longint key;
        code = $fscanf(fd, "%d %d", job, position);
        key = rec_key(job, position);
        code = $fscanf(fd, "%h %d %h %h %h %h %h", address, n, row_old, row_new, state_at, state_before, state_after);
        ab_row_addr[key] = address;
        ab_row_bytes[key] = n;
        ab_row_before[key] = row_old;
        ab_row_after[key] = row_new;
        ab_state_addr[key] = state_at;
        ab_state_before[key] = state_before;
        ab_state_after[key] = state_after;
      end else begin
        $fatal(1, "case file: unknown record %s", token);
      end
    end
  endfunction

  function automatic int job_index(int slot);
    for (int i = 0; i < n_jobs; i++) if (j_slot[i] == slot) return i;
    return -1;
  endfunction

  // Context write of job i, as lg_queue makes it at admission
  task automatic write_job(int i);
    jctx_info = '0;
    jctx_info[`LG_XU_TABLE+:`LG_TABLE_W] = j_table[i][`LG_TABLE_W-1:0];
    jctx_info[`LG_XU_GEN_SLOT] = j_gen[i][0];
    jctx_info[`LG_XU_IDX64] = j_idx64[i][0];
    jctx_info[`LG_XU_OOB+:2] = j_oob[i][1:0];
    jctx_info[`LG_XU_OPT] = j_opt[i][0];
    jctx_info[`LG_XU_PAD+:64] = j_pad[i];
    jctx_info[`LG_XU_NUM_IDX+:32] = j_count[i];
    jctx_info[`LG_XU_IDX_BASE+:64] = j_idx_base[i];
    jctx_info[`LG_XU_GRAD_BASE+:64] = j_grad_base[i];
    jctx_info[`LG_XU_STATE_BASE+:64] = j_state_base[i];
    jctx_info[`LG_XU_LR+:32] = j_lr[i];
    jctx_info[`LG_XU_EPS+:32] = j_eps[i];
    jctx_info[`LG_XU_TBL_BASE+:64] = j_tbl_base[i];
    jctx_info[`LG_XU_TBL_ROWS+:`LG_ROWS_W] = j_rows[i][`LG_ROWS_W-1:0];
    jctx_info[`LG_XU_TBL_DIM+:`LG_DIM_W] = j_dim[i][`LG_DIM_W-1:0];
    jctx_info[`LG_XU_TBL_FMT+:`LG_FMT_W] = j_fmt[i][`LG_FMT_W-1:0];
    jctx_info[`LG_XU_TBL_STRIDE+:32] = j_stride[i][31:0];
    jctx_job = j_slot[i][`LG_JOB_W-1:0];
    jctx_valid = 1;
    @(posedge clk);
    #1;
    cycle++;
    job_valid[j_slot[i]] = 1'b1;
    jctx_valid = 0;
  endtask

  function automatic int row_bytes(int i);
    return (j_fmt[i] == `LG_FMT_FP32 ? 4 : 2) * j_dim[i];
  endfunction

  function automatic longint row_address(int i, longint row);
    return j_tbl_base[i] + row * j_stride[i];
  endfunction

  function automatic longint grad_address(int i, int position);
    return j_grad_base[i] + 4 * j_dim[i] * position;
  endfunction

  function automatic longint state_address(int i, longint row);
    return j_state_base[i] + 4 * row;
  endfunction

  function automatic logic [7:0] mem_byte(longint address);
    longint line = address & ~64'h3F;
    if (!mem.exists(line)) return 8'h00;
    return mem[line][8*(address&63)+:8];
  endfunction

  // Row the index at a position names after pad and bounds, or -1
  function automatic longint index_row(int i, int position);
    int size = j_idx64[i] ? 8 : 4;
    logic [63:0] value = '0;
    for (int b = 0; b < size; b++) value[8*b+:8] = mem_byte(j_idx_base[i] + size * position + b);
    if (size == 4) value = {{32{value[31]}}, value[31:0]};
    if (value == j_pad[i]) return -1;
    if ($signed(value) < 0 || $signed(value) >= j_rows[i]) return -1;
    return longint'(value);
  endfunction

  // ------------------------------------------------------------------
  // Agents' state

  // Stream reads in flight
  int rd_count;
  longint rd_addr[MAX_READS];
  int rd_beats[MAX_READS];
  int rd_next[MAX_READS];
  int rd_tag[MAX_READS];
  int rd_queue[MAX_READS];
  longint rd_ready_at[MAX_READS];
  bit tag_busy[256];

  // Slots as seen at the ports
  int s_job[SLOTS];
  int s_position[SLOTS];
  bit s_lookup[SLOTS];
  bit s_pending[SLOTS];
  // The slot's ABORTED record is written and only its row is still to come
  bit s_recorded[SLOTS];
  longint s_row[SLOTS];
  bit s_taken[SLOTS];
  longint s_ok_at[SLOTS];
  bit s_wrote[SLOTS];
  int s_bursts[SLOTS];
  bit s_state_written[SLOTS];
  bit s_row_final[SLOTS];
  bit s_inv[SLOTS];
  int s_row_beats_written[SLOTS];
  int live_lookups;
  int live_max;

  // Lookups waiting for their take and their row
  int take_slot[$];
  longint take_at[$];
  int dl_slot[$];
  longint dl_at[$];
  int dl_job[$];

  // Row delivery in progress
  int dv_slot;
  int dv_chunk;
  int dv_chunks;
  bit dv_failed;
  int dv_resp;
  logic [31:0] dv_values[1024];
  int dv_fmt;
  int dv_dim;
  bit cv_update_pending;
  bit cv_final;

  // Write bursts
  bit wb_open;
  longint wb_addr;
  int wb_beats;
  int wb_count;
  int wb_resp;
  int wb_slot;
  bit wb_state;
  int b_slot[$];
  int b_resp[$];
  longint b_at[$];
  int bursts_of_queue[QUEUES];

  // Error records
  longint ue_at[$];
  int ue_queue[$];
  int records_of_queue[QUEUES];

  // Jobs
  int offer_next;
  bit job_taken[JOBS];
  int jobs_open_of_queue[QUEUES];

  // Lookup order per row: last position looked up, by {job, row}
  int last_position[longint];

  // Invalidation handshake
  int inv_wait;

  // Abort
  int abort_job;
  bit abort_sent;
  longint abort_cycle;
  longint abort_done_cycle;
  int abort_trigger_count;
  int stall_writes;
  bit orphan_rows;
  longint abort_cycles_max = 0;
  // Slots of the aborted queue holding a hazard with nothing written at the abort
  bit s_abort_held[SLOTS];
  longint release_wait_max = 0;
  int orphan_deliveries = 0;
  int chunk_wait_run = 0;
  int chunk_wait_max = 0;

  // Figures
  int wm_held_max = 0;
  longint held_offer_cycle;
  longint held_done_max = 0;
  int lookups_of_job[JOBS];
  int live_max_all = 0;
  int lookups_total = 0;
  int bursts_total = 0;

  // A row burst starts at the row's first line or, after a 4 KB split, at the
  // page; the state burst follows its own row
  int last_row_slot;

  function automatic int slot_of_write(longint address);
    for (int s = 0; s < SLOTS; s++) begin
      if (s_taken[s] && s_lookup[s] && !s_row_final[s]) begin
        int i = job_index(s_job[s]);
        longint row_low = row_address(i, s_row[s]);
        if (s_row_beats_written[s] == 0 && address == (row_low & ~64'h3F)) return s;
        if (s_row_beats_written[s] != 0 && address[11:0] == 0 && address > row_low &&
            address < row_low + row_bytes(i))
          return s;
      end
    end
    if (last_row_slot >= 0 && s_taken[last_row_slot] && s_row_final[last_row_slot] &&
        !s_state_written[last_row_slot] && j_opt[job_index(s_job[last_row_slot])] == 1)
      return last_row_slot + SLOTS;
    return -1;
  endfunction

  function automatic int outstanding_of_queue(int q);
    int n = jobs_open_of_queue[q] + bursts_of_queue[q] + records_of_queue[q];
    // A job handed back this cycle no longer holds its queue
    if (ujob_done_valid && (ujob_done_job >> 1) == q) n--;
    for (int r = 0; r < rd_count; r++) if (rd_queue[r] == q) n++;
    for (int s = 0; s < SLOTS; s++) if (((s_pending[s] && !s_recorded[s]) || s_taken[s]) && (s_job[s] >> 1) == q) n++;
    return n;
  endfunction

  // A job offered to an aborting queue holds the abort until it is taken
  function automatic bit offer_held(int q);
    for (int i = 0; i < n_jobs; i++)
      if (j_abort[i] >= 3 && (j_slot[i] >> 1) == q && !job_taken[j_slot[i]]) return 1;
    return 0;
  endfunction

  // ------------------------------------------------------------------
  // Observation of one cycle's transfers, made before the clock edge

  task automatic observe();
    // Job intake
    if (ujob_valid && ujob_ready) begin
      int i = job_index(ujob_job);
      if (i == abort_job && j_abort[i] == 4) begin
        // A completion seen in this cycle freed its context at the last edge
        int open = ujob_done_valid ? -1 : 0;
        for (int q = 0; q < QUEUES; q++) open += jobs_open_of_queue[q];
        if (open != CONTEXTS || d_seen[j_slot[i-1]] || (ujob_done_valid && ujob_done_job == j_slot[i-1]))
          fail($sformatf("job %0d taken with %0d jobs open, the scenario needs every context busy", ujob_job, open));
      end
      job_taken[ujob_job] = 1;
      jobs_open_of_queue[ujob_job>>1]++;
      offer_next = i + 1;
    end

    // Stream read requests
    if (su_req_valid && su_req_ready) begin
      checks++;
      if (rd_count == MAX_READS) $fatal(1, "too many stream reads");
      if (tag_busy[su_req_tag]) fail($sformatf("stream read tag %02x reused while outstanding", su_req_tag));
      if (su_req_addr[5:0] != 0 || su_req_beats < 1 || su_req_beats > 8 ||
          su_req_addr[11:6] + su_req_beats > 64)
        fail($sformatf("malformed stream read %x beats %0d", su_req_addr, su_req_beats));
      tag_busy[su_req_tag] = 1;
      rd_addr[rd_count] = su_req_addr;
      rd_beats[rd_count] = su_req_beats;
      rd_next[rd_count] = 0;
      rd_tag[rd_count] = su_req_tag;
      rd_queue[rd_count] = su_req_queue;
      rd_ready_at[rd_count] = cycle + $urandom_range(4, 60);
      rd_count++;
      // The first gradient read of a slot names its index position
      if (!su_req_tag[7] && su_req_tag[3:0] == 4'd0) begin
        int slot = su_req_tag[6:4];
        s_position[slot] = -1;
        for (int i = 0; i < n_jobs; i++) begin
          for (int k = 0; k < j_count[i]; k++) begin
            if ((grad_address(i, k) & ~64'h3F) == su_req_addr) begin
              s_position[slot] = k;
              s_job[slot] = j_slot[i];
            end
          end
        end
        if (s_position[slot] < 0) fail($sformatf("gradient read of slot %0d at %x names no index", slot, su_req_addr));
        else if ((s_job[slot] >> 1) != su_req_queue) fail("gradient read names another queue");
      end
    end

    // Lookups
    if (ul_valid && ul_ready) begin
      int slot = ul_slot;
      int i = job_index(ul_job);
      longint row;
      longint key;
      checks++;
      lookups_total++;
      if (i < 0 || ul_job != s_job[slot]) begin
        fail($sformatf("lookup of slot %0d names job %0d", slot, ul_job));
      end else begin
        row = index_row(i, s_position[slot]);
        if (ul_table != j_table[i] || ul_gen_slot != j_gen[i][0] || row < 0 || ul_row != row)
          fail($sformatf("lookup of slot %0d position %0d names table %0d row %0d, expected row %0d",
                         slot, s_position[slot], ul_table, ul_row, row));
        if (ul_beats != ((row_address(i, row) & 63) + row_bytes(i) + 63) / 64)
          fail($sformatf("lookup of slot %0d spans %0d beats", slot, ul_beats));
        if (s_lookup[slot]) fail($sformatf("second lookup of slot %0d", slot));
        if (s_pending[slot]) fail($sformatf("slot %0d looks up again before its last row was delivered", slot));
        key = (longint'(ul_job) << 40) | longint'(ul_row);
        if (last_position.exists(key) && last_position[key] >= s_position[slot])
          fail($sformatf("row %0d looked up for position %0d after position %0d", ul_row, s_position[slot],
                         last_position[key]));
        last_position[key] = s_position[slot];
        s_lookup[slot] = 1;
        s_pending[slot] = 1;
        s_recorded[slot] = 0;
        s_row[slot] = ul_row;
        s_wrote[slot] = 0;
        s_bursts[slot] = 0;
        s_state_written[slot] = 0;
        s_row_final[slot] = 0;
        s_inv[slot] = 0;
        s_row_beats_written[slot] = 0;
        live_lookups++;
        if (live_lookups > live_max) live_max = live_lookups;
        take_slot.push_back(slot);
        take_at.push_back(cycle + 3);
        dl_slot.push_back(slot);
        dl_at.push_back(cycle + $urandom_range(5, row_latency));
        dl_job.push_back(ul_job);
        lookups_of_job[ul_job]++;
        if (j_abort[i] == 1 && !abort_sent) abort_trigger_count++;
      end
    end

    // An update chunk whose slot shows uslot_ready waits only for the
    // unit's intake
    if (cv_valid && cv_update && !cv_ready_update) begin
      if (!uslot_ready[cv_uslot]) fail($sformatf("chunk of slot %0d offered while its slot is not ready", cv_uslot));
      chunk_wait_run++;
      if (chunk_wait_run > chunk_wait_max) chunk_wait_max = chunk_wait_run;
      if (chunk_wait_run == CHUNK_WAIT_MAX + 1)
        fail($sformatf("chunk of slot %0d waited over %0d cycles at cv_*", cv_uslot, CHUNK_WAIT_MAX));
    end else begin
      chunk_wait_run = 0;
    end

    // Row chunks taken
    if (cv_valid && cv_update && cv_ready_update) begin
      cv_update_pending = 0;
      if (cv_final) begin
        s_pending[cv_uslot] = 0;
        live_lookups--;
      end
    end

    // Write beats
    if (uw_valid && uw_ready) begin
      longint line;
      checks++;
      if (!wb_open) begin
        int owner = slot_of_write(uw_addr);
        wb_open = 1;
        wb_addr = uw_addr & ~64'h3F;
        wb_beats = uw_beats;
        wb_count = 0;
        wb_resp = 0;
        wb_slot = owner % SLOTS;
        wb_state = owner >= SLOTS;
        bursts_total++;
        if (owner < 0) begin
          fail($sformatf("write burst at %x belongs to no slot with a hazard", uw_addr));
          wb_slot = 0;
        end else begin
          int i = job_index(s_job[wb_slot]);
          if (cycle <= s_ok_at[wb_slot])
            fail($sformatf("slot %0d writes before its watermark (raised at %0d)", wb_slot, s_ok_at[wb_slot]));
          if (s_row_final[wb_slot] && !wb_state) fail($sformatf("slot %0d writes its row twice", wb_slot));
          if (wb_state && !s_row_final[wb_slot]) fail($sformatf("slot %0d writes its state before its row", wb_slot));
          if (wb_state && (uw_beats != 1 || uw_addr != (state_address(i, s_row[wb_slot]) & ~64'h3F)))
            fail($sformatf("slot %0d state burst at %x", wb_slot, uw_addr));
          s_wrote[wb_slot] = 1;
          s_bursts[wb_slot]++;
          if (!wb_state) last_row_slot = wb_slot;
          bursts_of_queue[s_job[wb_slot]>>1]++;
          if (j_abort[i] == 2 && !abort_sent && !wb_state) abort_trigger_count++;
        end
      end
      line = wb_addr + 64 * wb_count;
      if (!mem.exists(line)) begin
        fail($sformatf("write outside the image at %x", line));
      end else if (write_error.exists(line)) begin
        if (wb_resp == 0) wb_resp = write_error[line];
      end else begin
        for (int b = 0; b < 64; b++) if (uw_strb[b]) mem[line][8*b+:8] = uw_data[8*b+:8];
      end
      if (!wb_state) s_row_beats_written[wb_slot]++;
      wb_count++;
      if (uw_last != (wb_count == wb_beats)) fail($sformatf("burst at %x: last on beat %0d of %0d", wb_addr, wb_count, wb_beats));
      if (wb_count == wb_beats || uw_last) begin
        int i = job_index(s_job[wb_slot]);
        longint row_low = row_address(i, s_row[wb_slot]);
        wb_open = 0;
        if (!wb_state && s_row_beats_written[wb_slot] == ((row_low & 63) + row_bytes(i) + 63) / 64)
          s_row_final[wb_slot] = 1;
        if (wb_state) s_state_written[wb_slot] = 1;
        b_slot.push_back(wb_slot);
        b_resp.push_back(wb_resp);
        b_at.push_back(cycle + $urandom_range(2, 40));
      end
    end

    // Invalidations
    if (uinv_valid && uinv_ready) begin
      int found = -1;
      checks++;
      for (int s = 0; s < SLOTS; s++)
        if (s_lookup[s] && s_taken[s] && s_job[s] >= 0 && s_row[s] == uinv_row &&
            j_table[job_index(s_job[s])] == uinv_table && j_gen[job_index(s_job[s])] == uinv_slot && s_wrote[s])
          found = s;
      if (found < 0) begin
        fail($sformatf("invalidation of table %0d row %0d, which no slot wrote", uinv_table, uinv_row));
      end else begin
        int i = job_index(s_job[found]);
        if (!s_row_final[found] || (j_opt[i] == 1 && !s_state_written[found]) || s_bursts[found] != 0)
          fail($sformatf("slot %0d invalidates before both writes have their responses", found));
        if (s_inv[found]) fail($sformatf("slot %0d invalidates twice", found));
        s_inv[found] = 1;
      end
      inv_wait = 0;
    end

    // Error records
    if (ue_valid && ue_ready) begin
      longint key = rec_key(ue_job, ue_pos);
      int i = job_index(ue_job);
      checks++;
      if (i < 0) begin
        fail($sformatf("error record of unknown job %0d", ue_job));
      end else if (j_abort[i] != 0) begin
        if (ue_cause != `LG_EC_ABORTED || ue_resp != 0 || !ab_row_addr.exists(key) || rec_seen.exists(key))
          fail($sformatf("job %0d record at %0d cause %0d resp %0d", ue_job, ue_pos, ue_cause, ue_resp));
        rec_seen[key] = 1;
      end else if (!rec_legal.exists(key)) begin
        fail($sformatf("job %0d position %0d got record cause %0d resp %0d, none expected", ue_job, ue_pos,
                       ue_cause, ue_resp));
      end else begin
        bit legal = 0;
        foreach (rec_legal[key][k]) if (rec_legal[key][k] == ue_cause * 4 + ue_resp) legal = 1;
        if (!legal) fail($sformatf("job %0d position %0d got cause %0d resp %0d", ue_job, ue_pos, ue_cause, ue_resp));
        if (rec_seen.exists(key)) fail($sformatf("job %0d position %0d got a second record", ue_job, ue_pos));
        rec_seen[key] = 1;
      end
      for (int s = 0; s < SLOTS; s++)
        if (s_pending[s] && s_job[s] == ue_job && s_position[s] == ue_pos) s_recorded[s] = 1;
      records_of_job[ue_job]++;
      records_of_queue[ue_job>>1]++;
      ue_at.push_back(cycle + $urandom_range(2, 30));
      ue_queue.push_back(ue_job >> 1);
    end

    // Job completion
    if (ujob_done_valid) begin
      int job = ujob_done_job;
      checks++;
      if (!job_taken[job] || d_seen[job]) fail($sformatf("completion of job %0d out of turn", job));
      d_seen[job] = 1;
      job_done[job] = 1;
      if (abort_job >= 0 && j_abort[abort_job] == 4 && job == j_slot[abort_job]) begin
        if (cycle - held_offer_cycle > held_done_max) held_done_max = cycle - held_offer_cycle;
        if (cycle - held_offer_cycle > HELD_DONE_MAX)
          fail($sformatf("job %0d of an aborting queue completed %0d cycles after its offer", job,
                         cycle - held_offer_cycle));
      end
      d_seen_status[job] = ujob_done_status;
      d_seen_count[job] = ujob_done_count;
      d_seen_errors[job] = ujob_done_errors;
      if (ujob_done_errors != records_of_job[job])
        fail($sformatf("job %0d reports %0d errors after %0d records", job, ujob_done_errors, records_of_job[job]));
      if (d_expected[job] && (ujob_done_status != d_status[job] || ujob_done_count != d_count[job] ||
                              ujob_done_errors != d_errors[job]))
        fail($sformatf("job %0d done status %0d count %0d errors %0d, expected %0d %0d %0d", job, ujob_done_status,
                       ujob_done_count, ujob_done_errors, d_status[job], d_count[job], d_errors[job]));
      jobs_open_of_queue[job>>1]--;
    end

    // Hazard release
    if (haz_release_valid) begin
      int slot = haz_release_slot;
      checks++;
      if (!s_taken[slot]) begin
        fail($sformatf("release of slot %0d without a take", slot));
      end else if (s_wrote[slot]) begin
        int i = job_index(s_job[slot]);
        if (!s_row_final[slot] || (j_opt[i] == 1 && !s_state_written[slot]) || s_bursts[slot] != 0 || !s_inv[slot])
          fail($sformatf("slot %0d released before its writes, responses and invalidation", slot));
      end
      if (s_abort_held[slot] && !s_wrote[slot]) begin
        if (cycle - abort_cycle > release_wait_max) release_wait_max = cycle - abort_cycle;
        if (cycle - abort_cycle > 64)
          fail($sformatf("slot %0d of the aborted queue released its hazard %0d cycles after the abort", slot,
                         cycle - abort_cycle));
      end
      s_abort_held[slot] = 0;
      s_taken[slot] = 0;
      s_lookup[slot] = 0;
    end
  endtask

  // ------------------------------------------------------------------
  // Drive one cycle, just after the clock edge

  task automatic start_row(int slot, int job);
    int i = job_index(job);
    longint low = row_address(i, s_row[slot]);
    int size = row_bytes(i);
    dv_slot = slot;
    dv_chunk = 0;
    dv_failed = 0;
    dv_resp = 0;
    dv_fmt = j_fmt[i];
    dv_dim = j_dim[i];
    for (longint line = low & ~64'h3F; line < low + size; line += 64) begin
      if (read_error.exists(line) && !dv_failed) begin
        dv_failed = 1;
        dv_resp = read_error[line];
      end else if (!mem.exists(line)) begin
        fail($sformatf("row read outside the image at %x", line));
      end
    end
    for (int e = 0; e < dv_dim; e++) begin
      if (dv_fmt == `LG_FMT_FP32)
        dv_values[e] = {mem_byte(low + 4 * e + 3), mem_byte(low + 4 * e + 2), mem_byte(low + 4 * e + 1), mem_byte(low + 4 * e)};
      else dv_values[e] = {mem_byte(low + 2 * e + 1), mem_byte(low + 2 * e), 16'h0000};
    end
    // FP32 rows come in half groups of 32 lanes, other formats in groups of 64
    dv_chunks = dv_fmt == `LG_FMT_FP32 ? (dv_dim + 31) / 32 : (dv_dim + 63) / 64;
    if (dv_failed) dv_chunks = 1;
  endtask

  task automatic drive_chunk();
    int low;
    int high;
    int group;
    cv_valid = 1;
    cv_update = 1;
    cv_uslot = dv_slot[`LG_USLOT_W-1:0];
    cv_data = {64{$urandom()}};
    cv_mask = '0;
    cv_end = dv_failed;
    cv_resp = dv_failed ? dv_resp[1:0] : 2'b00;
    cv_cause = dv_failed ? `LG_EC_ROW_READ : `LG_EC_NONE;
    cv_first = !dv_failed && dv_chunk == 0;
    cv_last = !dv_failed && dv_chunk == dv_chunks - 1;
    if (!dv_failed) begin
      if (dv_fmt == `LG_FMT_FP32) begin
        group = dv_chunk / 2;
        low = 64 * group + 32 * (dv_chunk % 2);
        high = low + 32;
      end else begin
        group = dv_chunk;
        low = 64 * group;
        high = low + 64;
      end
      cv_group = group[`LG_GROUP_W-1:0];
      for (int e = low; e < high && e < dv_dim; e++) begin
        cv_mask[e-64*group] = 1'b1;
        cv_data[32*(e-64*group)+:32] = dv_values[e];
      end
    end
    cv_update_pending = 1;
    dv_chunk++;
  endtask

  bit dv_active;

  // A held job's batch keeps every context busy until the job has completed:
  // the other jobs' error records get no write response before then
  function automatic bit records_held();
    return abort_job >= 0 && j_abort[abort_job] == 4 && !d_seen[j_slot[abort_job]];
  endfunction

  // A held job's queue is aborted once it is next to be offered, every
  // context is taken and the job ahead of it has most of its walk to go
  function automatic bit abort_due();
    int open = 0;
    int ahead;
    if (j_abort[abort_job] != 4) return abort_trigger_count >= j_abort_count[abort_job];
    ahead = abort_job - 1;
    for (int q = 0; q < QUEUES; q++) open += jobs_open_of_queue[q];
    return offer_next == abort_job && open == CONTEXTS && job_taken[j_slot[ahead]] &&
           lookups_of_job[j_slot[ahead]] + 32 < j_count[ahead];
  endfunction

  task automatic drive();
    int pick;

    // A completed job's slot is free from the edge after its completion
    for (int j = 0; j < JOBS; j++) if (job_done[j]) job_valid[j] = 1'b0;
    job_done = '{default: 0};

    // Job offers, in batch order, each held until the edge that takes it
    if (!ujob_valid || job_taken[ujob_job]) begin
      ujob_valid = 0;
      if (offer_next < n_jobs && !job_taken[j_slot[offer_next]] && $urandom_range(0, 99) < 20 &&
          (j_abort[offer_next] < 3 || abort_sent)) begin
        ujob_valid = 1;
        ujob_job = j_slot[offer_next][`LG_JOB_W-1:0];
        if (offer_next == abort_job) held_offer_cycle = cycle;
      end
    end

    // Stream reads: requests taken most cycles, beats of ready reads interleaved
    su_req_ready = $urandom_range(0, 99) < 80;
    sr_valid = 0;
    sr_last = 0;
    pick = -1;
    for (int r = 0; r < rd_count; r++) begin
      if (rd_ready_at[r] <= cycle && (pick < 0 || $urandom_range(0, 2) == 0)) pick = r;
    end
    if (pick >= 0 && $urandom_range(0, 99) < 85) begin
      longint line = rd_addr[pick] + 64 * rd_next[pick];
      sr_valid = 1;
      sr_client = `LG_SR_UPDATE;
      sr_tag = rd_tag[pick][`LG_SR_TAG_W-1:0];
      sr_resp = read_error.exists(line) ? read_error[line][1:0] : 2'b00;
      if (!mem.exists(line)) begin
        sr_data = {16{$urandom()}};
        if (!rd_tag[pick][7]) fail($sformatf("stream read outside the image at %x", line));
      end else begin
        sr_data = mem[line];
      end
      rd_next[pick]++;
      sr_last = rd_next[pick] == rd_beats[pick];
      if (sr_last) begin
        tag_busy[rd_tag[pick]] = 0;
        for (int r = pick; r < rd_count - 1; r++) begin
          rd_addr[r] = rd_addr[r+1];
          rd_beats[r] = rd_beats[r+1];
          rd_next[r] = rd_next[r+1];
          rd_tag[r] = rd_tag[r+1];
          rd_queue[r] = rd_queue[r+1];
          rd_ready_at[r] = rd_ready_at[r+1];
        end
        rd_count--;
      end
    end else if ($urandom_range(0, 99) < 5) begin
      // Another client's beat, which the unit must ignore
      sr_valid = 1;
      sr_client = `LG_SR_INDEX;
      sr_tag = $urandom();
      sr_data = {16{$urandom()}};
      sr_resp = 2'b10;
      sr_last = 1;
    end

    // Lookups and hazard takes
    ul_ready = $urandom_range(0, 99) < 70;
    haz_take_valid = 0;
    if (take_slot.size() > 0 && take_at[0] <= cycle) begin
      int slot = take_slot.pop_front();
      int held = $urandom_range(0, wm_max);
      void'(take_at.pop_front());
      haz_take_valid = 1;
      haz_take_slot = slot[`LG_USLOT_W-1:0];
      haz_take_key = {j_table[job_index(s_job[slot])][`LG_TABLE_W-1:0], j_gen[job_index(s_job[slot])][0],
                      s_row[slot][`LG_ROW_W-1:0]};
      s_taken[slot] = 1;
      s_ok_at[slot] = cycle + held;
      if (held > wm_held_max) wm_held_max = held;
    end
    for (int s = 0; s < SLOTS; s++) haz_write_ok[s] = s_taken[s] && cycle >= s_ok_at[s];

    // Row delivery in walk order, one row at a time, with gather chunks between
    if (cv_valid && !(cv_update && cv_update_pending)) cv_valid = 0;
    if (!cv_valid) begin
      // As in lg_assemble, a row goes out once its slot shows uslot_ready
      if (!dv_active && dl_slot.size() > 0 && dl_at[0] <= cycle && uslot_ready[dl_slot[0]]) begin
        int slot = dl_slot.pop_front();
        int job = dl_job.pop_front();
        void'(dl_at.pop_front());
        if (orphan_rows && abort_sent && abort_done_cycle == 0 && (job >> 1) == abort_queue)
          fail($sformatf("abort of queue %0d still waits when its late row of slot %0d comes", abort_queue, slot));
        start_row(slot, job);
        dv_active = 1;
      end
      if ($urandom_range(0, 99) < 5) begin
        cv_valid = 1;
        cv_update = 0;
        cv_end = 0;
        cv_uslot = $urandom();
        cv_mask = '1;
        cv_first = 1;
        cv_last = 1;
        cv_data = {64{$urandom()}};
      end else if (dv_active && $urandom_range(0, 99) < 80) begin
        drive_chunk();
        cv_final = dv_chunk == dv_chunks;
        if (cv_final) dv_active = 0;
      end
    end

    // Write bursts and their responses in order
    uw_ready = stall_writes > 0 ? 1'b0 : ($urandom_range(0, 99) < 75);
    if (stall_writes > 0) stall_writes--;
    uw_done_valid = 0;
    if (b_slot.size() > 0 && b_at[0] <= cycle) begin
      int slot = b_slot.pop_front();
      int resp = b_resp.pop_front();
      void'(b_at.pop_front());
      uw_done_valid = 1;
      uw_done_resp = resp[1:0];
      s_bursts[slot]--;
      bursts_of_queue[s_job[slot]>>1]--;
    end

    // Invalidation, acknowledged a few cycles after it is asked
    uinv_ready = 0;
    if (uinv_valid) begin
      inv_wait++;
      if (inv_wait > 1 && $urandom_range(0, 3) == 0) uinv_ready = 1;
    end

    // Error records and their write responses in order
    ue_ready = $urandom_range(0, 99) < 70;
    ue_done_valid = 0;
    if (ue_at.size() > 0 && ue_at[0] <= cycle && !records_held()) begin
      void'(ue_at.pop_front());
      records_of_queue[ue_queue.pop_front()]--;
      ue_done_valid = 1;
      ue_done_resp = 2'b00;
    end

    // Abort of a queue, when its job reaches the trigger
    abort_valid = 0;
    if (abort_job >= 0 && !abort_sent && abort_due()) begin
      abort_valid = 1;
      abort_queue = j_slot[abort_job][`LG_JOB_W-1:1];
      abort_active[j_slot[abort_job][`LG_JOB_W-1:1]] = 1'b1;
      abort_sent = 1;
      abort_cycle = cycle;
      if (j_abort[abort_job] == 2) stall_writes = 40;
      for (int s = 0; s < SLOTS; s++)
        s_abort_held[s] = s_taken[s] && !s_wrote[s] && (s_job[s] >> 1) == abort_queue;
      // The aborted queue's entries are orphans and land late, behind every other row
      if (orphan_rows) begin
        int keep_slot[$];
        longint keep_at[$];
        int keep_job[$];
        int late_slot[$];
        int late_job[$];
        while (dl_slot.size() > 0) begin
          int slot = dl_slot.pop_front();
          longint at = dl_at.pop_front();
          int job = dl_job.pop_front();
          if ((job >> 1) == abort_queue) begin
            late_slot.push_back(slot);
            late_job.push_back(job);
          end else begin
            keep_slot.push_back(slot);
            keep_at.push_back(at);
            keep_job.push_back(job);
          end
        end
        dl_slot = keep_slot;
        dl_at = keep_at;
        dl_job = keep_job;
        foreach (late_slot[k]) begin
          dl_slot.push_back(late_slot[k]);
          dl_at.push_back(cycle + 400);
          dl_job.push_back(late_job[k]);
          orphan_deliveries++;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // One batch

  task automatic check_memory();
    foreach (expect_line[address]) begin
      checks++;
      if (mem[address] !== expect_line[address]) begin
        for (int b = 0; b < 64; b++) begin
          if (mem[address][8*b+:8] !== expect_line[address][8*b+:8]) begin
            fail($sformatf("line %x byte %0d is %02x, expected %02x", address, b, mem[address][8*b+:8],
                           expect_line[address][8*b+:8]));
            break;
          end
        end
      end
    end
  endtask

  // An aborted job: every index is applied whole or not at all, and the
  // counts match what was applied and recorded
  task automatic check_abort();
    int applied = 0;
    int job = j_slot[abort_job];
    foreach (ab_row_addr[key]) begin
      line_t row = '0;
      logic [31:0] state;
      bit row_new;
      bit row_old;
      bit state_new;
      bit state_old;
      for (int b = 0; b < ab_row_bytes[key]; b++) row[8*b+:8] = mem_byte(ab_row_addr[key] + b);
      for (int b = 0; b < 4; b++) state[8*b+:8] = mem_byte(ab_state_addr[key] + b);
      row_new = row == ab_row_after[key];
      row_old = row == ab_row_before[key];
      state_new = j_opt[abort_job] == 0 || state == ab_state_after[key];
      state_old = j_opt[abort_job] == 0 || state == ab_state_before[key];
      checks++;
      if (row_new && state_new) begin
        applied++;
        if (rec_seen.exists(key)) fail($sformatf("position %0d was applied and got a record", key & 'hFFFF));
      end else if (!(row_old && state_old)) begin
        fail($sformatf("position %0d: row and state neither as before nor as after", key & 'hFFFF));
      end
    end
    if (!d_seen[job]) fail("aborted job has no completion");
    else if (d_seen_status[job] != `LG_CS_ABORTED || d_seen_errors[job] != records_of_job[job] ||
             d_seen_count[job] != applied + records_of_job[job])
      fail($sformatf("aborted job: status %0d count %0d errors %0d with %0d applied and %0d records",
                     d_seen_status[job], d_seen_count[job], d_seen_errors[job], applied, records_of_job[job]));
    if (applied == 0 && j_abort[abort_job] == 2) fail("no index of the aborted job was written");
    if (applied == j_count[abort_job]) fail("the abort stopped nothing");
    $display("batch %s: abort left %0d of %0d indices applied, %0d records, queue free %0d cycles after it",
             batch_name, applied, j_count[abort_job], records_of_job[job], abort_done_cycle - abort_cycle);
  endtask

  task automatic run_batch();
    longint start = cycle;
    bit all_done;
    for (int i = 0; i < n_jobs; i++) write_job(i);
    for (int j = 0; j < JOBS; j++) job_taken[j] = 0;
    for (int q = 0; q < QUEUES; q++) begin
      jobs_open_of_queue[q] = 0;
      bursts_of_queue[q] = 0;
      records_of_queue[q] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      s_job[s] = -1;
      s_position[s] = -1;
      s_lookup[s] = 0;
      s_pending[s] = 0;
      s_recorded[s] = 0;
      s_taken[s] = 0;
      s_ok_at[s] = 0;
      s_bursts[s] = 0;
      s_wrote[s] = 0;
    end
    last_position.delete();
    last_row_slot = -1;
    offer_next = 0;
    live_lookups = 0;
    live_max = 0;
    abort_job = -1;
    abort_sent = 0;
    abort_trigger_count = 0;
    abort_done_cycle = 0;
    for (int i = 0; i < n_jobs; i++) if (j_abort[i] == 1 || j_abort[i] == 2 || j_abort[i] == 4) abort_job = i;
    for (int j = 0; j < JOBS; j++) lookups_of_job[j] = 0;
    orphan_rows = 0;
    for (int i = 0; i < n_jobs; i++) if (j_abort[i] == 3) orphan_rows = 1;
    for (int s = 0; s < SLOTS; s++) s_abort_held[s] = 0;

    forever begin
      @(negedge clk);

      // The unit holds a queue while anything of it is outstanding
      for (int q = 0; q < QUEUES; q++) begin
        if (!update_q_busy[q] && outstanding_of_queue(q) != 0) begin
          fail($sformatf("queue %0d shows free with %0d transfers outstanding", q, outstanding_of_queue(q)));
        end
      end
      observe();
      if (abort_sent && abort_done_cycle == 0 && cycle > abort_cycle + 1 && !update_q_busy[abort_queue] &&
          jobs_open_of_queue[abort_queue] == 0 && !offer_held(abort_queue)) begin
        abort_done_cycle = cycle;
        abort_active[abort_queue] = 1'b0;
        if (cycle - abort_cycle > abort_cycles_max) abort_cycles_max = cycle - abort_cycle;
        if (j_abort[abort_job] == 4 && cycle - abort_cycle > HELD_ABORT_MAX)
          fail($sformatf("abort of queue %0d took %0d cycles", abort_queue, cycle - abort_cycle));
      end

      @(posedge clk);
      #1;
      cycle++;
      if (cycle - start > max_cycles) begin
        fail($sformatf("stuck (watchdog at %0d cycles)", max_cycles));
        return;
      end
      drive();

      all_done = offer_next == n_jobs && !ujob_valid;
      for (int i = 0; i < n_jobs; i++) if (!d_seen[j_slot[i]]) all_done = 0;
      if (all_done && update_q_busy == 0 && rd_count == 0 && b_slot.size() == 0 && ue_at.size() == 0 && !dv_active &&
          dl_slot.size() == 0 && !cv_valid) begin
        repeat (20) @(posedge clk);
        break;
      end
    end

    if (rd_count != 0 || b_slot.size() != 0 || take_slot.size() != 0) fail("transfers left at the end");
    for (int s = 0; s < SLOTS; s++) if (s_taken[s]) fail($sformatf("slot %0d holds its hazard at the end", s));
    foreach (rec_legal[key]) if (!rec_seen.exists(key)) fail($sformatf("no record for job %0d position %0d", key >> 40, key & 'hFFFF));
    check_memory();
    if (abort_job >= 0) check_abort();
    if (need_full != 0 && live_max != SLOTS) fail($sformatf("only %0d lookups were in flight at once", live_max));
    if (live_max > live_max_all) live_max_all = live_max;
    $display("batch %s: %0d jobs in %0d cycles, up to %0d lookups in flight", batch_name, n_jobs, cycle - start,
             live_max);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40000;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    void'($urandom(seed));
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);

    jctx_valid = 0;
    jctx_job = 0;
    jctx_info = '0;
    job_valid = '0;
    job_done = '{default: 0};
    abort_valid = 0;
    abort_queue = 0;
    abort_active = '0;
    haz_valid = '0;
    haz_key = '0;
    haz_take_valid = 0;
    haz_take_slot = 0;
    haz_take_key = 0;
    haz_write_ok = '0;
    ujob_valid = 0;
    ujob_job = 0;
    su_req_ready = 0;
    sr_valid = 0;
    sr_client = 0;
    sr_tag = 0;
    sr_data = 0;
    sr_resp = 0;
    sr_last = 0;
    ul_ready = 0;
    cv_valid = 0;
    cv_lane = 0;
    cv_job = 0;
    cv_update = 0;
    cv_uslot = 0;
    cv_group = 0;
    cv_mask = 0;
    cv_first = 0;
    cv_last = 0;
    cv_data = 0;
    cv_weight = 0;
    cv_end = 0;
    cv_count = 0;
    cv_cause = 0;
    cv_resp = 0;
    cv_pos = 0;
    uw_ready = 0;
    uw_done_valid = 0;
    uw_done_resp = 0;
    uinv_ready = 0;
    ue_ready = 0;
    ue_done_valid = 0;
    ue_done_resp = 0;
    dv_active = 0;
    cv_final = 0;
    wb_open = 0;
    stall_writes = 0;
    inv_wait = 0;
    for (int t = 0; t < 256; t++) tag_busy[t] = 0;
    rd_count = 0;

    repeat (5) @(posedge clk);
    #1 rst_n = 1;

    while (errors == 0 && read_batch()) run_batch();

    $display("checks %0d lookups %0d bursts %0d, up to %0d lookups in flight, watermark held up to %0d cycles, abort done after %0d cycles at most, unwritten slots released %0d cycles after an abort at most, %0d late orphan rows, held job done %0d cycles after its offer, update chunk refused up to %0d cycles in a row",
             checks, lookups_total, bursts_total, live_max_all, wm_held_max, abort_cycles_max, release_wait_max,
             orphan_deliveries, held_done_max, chunk_wait_max);
    if (errors == 0 && checks > 0) $display("1 passed");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

  always @(posedge clk) if (rst_n && !upd_present) fail("upd_present is low");

endmodule
