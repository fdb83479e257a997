`include "lg_defines.vh"

// lg_update_data unit testbench. It plays lg_update_ctl and lg_convert from a
// case file written by gen_update.py, runs up to eight slots at once with
// gradient beats out of order, row chunks interleaved with cv_end and gather
// transfers, cancels and write back-pressure, and checks the step, the new
// state and every written beat against the file.
module tb_update;

  localparam int SLOTS = `LG_NUM_USLOTS;
  localparam int MAX_BEATS = 65;
  localparam int MAX_CHUNKS = 32;

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;
  int seed;
  int ready_pct;
  int max_cycles;
  string vectors;

  always #5 clk = ~clk;

  // DUT ports
  logic                              jctx_valid;
  logic [           `LG_JOB_W-1:0]   jctx_job;
  logic [            `LG_XU_W-1:0]   jctx_info;
  logic [        `LG_NUM_JOBS-1:0]   job_valid;
  logic                              sd_start_valid;
  logic [         `LG_USLOT_W-1:0]   sd_start_slot;
  logic [           `LG_JOB_W-1:0]   sd_start_job;
  logic [                     5:0]   sd_start_grad_offset;
  logic [                     5:0]   sd_start_row_offset;
  logic                              sd_grad_valid;
  logic [         `LG_USLOT_W-1:0]   sd_grad_slot;
  logic [         `LG_BEATS_W-1:0]   sd_grad_beat;
  logic [          `LG_DATA_W-1:0]   sd_grad_data;
  logic                              sd_grad_done_valid;
  logic [         `LG_USLOT_W-1:0]   sd_grad_done_slot;
  logic                              sd_state_valid;
  logic [         `LG_USLOT_W-1:0]   sd_state_slot;
  logic [                    31:0]   sd_state_value;
  wire                               ds_step_valid;
  wire  [         `LG_USLOT_W-1:0]   ds_step_slot;
  logic                              cv_valid;
  logic                              cv_update;
  logic [         `LG_USLOT_W-1:0]   cv_uslot;
  logic [         `LG_GROUP_W-1:0]   cv_group;
  logic [           `LG_LANES-1:0]   cv_mask;
  logic                              cv_first;
  logic                              cv_last;
  logic [     `LG_LANE_DATA_W-1:0]   cv_data;
  logic                              cv_end;
  wire                               cv_ready_update;
  wire  [       `LG_NUM_USLOTS-1:0]  row_ready;
  wire                               ds_done_valid;
  wire  [         `LG_USLOT_W-1:0]   ds_done_slot;
  wire  [                    31:0]   ds_done_state;
  logic                              sd_write_valid;
  wire                               sd_write_ready;
  logic [         `LG_USLOT_W-1:0]   sd_write_slot;
  wire                               dw_valid;
  logic                              dw_ready;
  wire  [          `LG_DATA_W-1:0]   dw_data;
  wire  [          `LG_STRB_W-1:0]   dw_strb;
  wire                               dw_last;
  logic                              sd_cancel_valid;
  logic [         `LG_USLOT_W-1:0]   sd_cancel_slot;

  lg_update_data dut (.*);

  bind lg_update_data lg_update_data_chk u_chk (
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

  // Cases of the batch in hand
  int n_cases;
  int c_slot[SLOTS];
  int c_job[SLOTS];
  int c_fmt[SLOTS];
  int c_dim[SLOTS];
  int c_opt[SLOTS];
  logic [31:0] c_lr[SLOTS];
  logic [31:0] c_eps[SLOTS];
  int c_goff[SLOTS];
  int c_roff[SLOTS];
  logic [31:0] c_state[SLOTS];
  int c_cancel[SLOTS];
  int n_grad[SLOTS];
  int g_beat[SLOTS][MAX_BEATS];
  logic [`LG_DATA_W-1:0] g_data[SLOTS][MAX_BEATS];
  int n_chunk[SLOTS];
  int k_group[SLOTS][MAX_CHUNKS];
  logic [63:0] k_mask[SLOTS][MAX_CHUNKS];
  bit k_first[SLOTS][MAX_CHUNKS];
  bit k_last[SLOTS][MAX_CHUNKS];
  logic [`LG_LANE_DATA_W-1:0] k_data[SLOTS][MAX_CHUNKS];
  logic [31:0] e_state[SLOTS];
  int n_out[SLOTS];
  logic [63:0] o_strb[SLOTS][MAX_BEATS];
  bit o_last[SLOTS][MAX_BEATS];
  logic [`LG_DATA_W-1:0] o_data[SLOTS][MAX_BEATS];

  // Progress of each case
  bit started[SLOTS];
  int start_at[SLOTS];
  int next_grad[SLOTS];
  bit grad_all_sent[SLOTS];
  bit grad_done_sent[SLOTS];
  longint grad_done_cycle[SLOTS];
  bit state_sent[SLOTS];
  int state_at[SLOTS];
  bit stepped[SLOTS];
  bit early[SLOTS];
  bit redo[SLOTS];
  int redo_at[SLOTS];
  longint restart_cycle[SLOTS];
  longint state_cycle[SLOTS];
  int next_chunk[SLOTS];
  bit cancelled[SLOTS];
  longint cancel_cycle[SLOTS];
  bit row_done[SLOTS];
  bit written[SLOTS];
  int out_index;
  int writing;
  bit write_asked;

  // Handshakes seen at the falling edge, used at the next rising edge
  bit cv_took;
  int cv_case = -1;

  // Figures
  int ready_low_run = 0;
  int ready_low_max = 0;
  int early_chunks = 0;
  int early_wait_run = 0;
  int early_wait_max = 0;
  int restarts = 0;
  int end_transfers = 0;
  int gather_transfers = 0;
  int beats_checked = 0;
  longint step_wait_max = 0;

  function automatic int case_of_slot(int slot);
    for (int i = 0; i < n_cases; i++) if (c_slot[i] == slot) return i;
    return -1;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Case file
  int fd;

  function automatic bit read_batch(output string name);
    string token;
    int i;
    int code;
    n_cases = 0;
    code = $fscanf(fd, "%s", token);
    if (code != 1) return 0;
    if (token != "batch") $fatal(1, "case file: expected batch, got %s", token);
    code = $fscanf(fd, "%s", name);
    forever begin
      code = $fscanf(fd, "%s", token);
      if (code != 1) $fatal(1, "case file ends inside a batch");
      if (token == "end") return 1;
      if (token != "case") $fatal(1, "case file: expected case, got %s", token);
      i = n_cases++;
      code = $fscanf(fd, "%d %d %d %d %d %h %h %d %d %h %d", c_slot[i], c_job[i], c_fmt[i],
                     c_dim[i], c_opt[i], c_lr[i], c_eps[i], c_goff[i], c_roff[i], c_state[i],
                     c_cancel[i]);
      if (code != 11) $fatal(1, "case file: bad case line");
      n_grad[i] = 0;
      n_chunk[i] = 0;
      n_out[i] = 0;
      forever begin
        code = $fscanf(fd, "%s", token);
        if (token == "e") break;
        if (token == "g") begin
          code = $fscanf(fd, "%d %h", g_beat[i][n_grad[i]], g_data[i][n_grad[i]]);
          n_grad[i]++;
        end else if (token == "c") begin
          code = $fscanf(fd, "%d %h %d %d %h", k_group[i][n_chunk[i]], k_mask[i][n_chunk[i]],
                         k_first[i][n_chunk[i]], k_last[i][n_chunk[i]], k_data[i][n_chunk[i]]);
          n_chunk[i]++;
        end else if (token == "s") begin
          code = $fscanf(fd, "%h", e_state[i]);
        end else if (token == "o") begin
          code = $fscanf(fd, "%h %d %h", o_strb[i][n_out[i]], o_last[i][n_out[i]],
                         o_data[i][n_out[i]]);
          n_out[i]++;
        end else begin
          $fatal(1, "case file: unknown record %s", token);
        end
      end
    end
  endfunction

  // Context write of case i's job, as lg_queue makes it at admission
  task automatic write_job(int i);
    @(negedge clk);
    jctx_info = '0;
    jctx_info[`LG_XU_OPT] = c_opt[i][0];
    jctx_info[`LG_XU_LR+:32] = c_lr[i];
    jctx_info[`LG_XU_EPS+:32] = c_eps[i];
    jctx_info[`LG_XU_TBL_DIM+:`LG_DIM_W] = c_dim[i][`LG_DIM_W-1:0];
    jctx_info[`LG_XU_TBL_FMT+:`LG_FMT_W] = c_fmt[i][`LG_FMT_W-1:0];
    jctx_job = c_job[i][`LG_JOB_W-1:0];
    jctx_valid = 1;
    @(posedge clk);
    job_valid[c_job[i]] <= 1'b1;
    @(negedge clk);
    jctx_valid = 0;
  endtask

  function automatic bit case_finished(int i);
    if (c_cancel[i] == -2) return started[i] && cancelled[i] && next_grad[i] == n_grad[i];
    if (c_cancel[i] >= 0) return cancelled[i] && next_chunk[i] == n_chunk[i];
    return written[i];
  endfunction

  // One batch, all of its slots at once
  task automatic run_batch(string name);
    longint batch_start = cycle;
    bit all_done;
    bit dw_took;
    int cands[$];
    logic [`LG_LANE_DATA_W-1:0] junk;

    for (int i = 0; i < n_cases; i++) write_job(i);
    for (int i = 0; i < n_cases; i++) begin
      started[i] = 0;
      start_at[i] = $urandom_range(0, 150) + 2 * i;
      next_grad[i] = 0;
      grad_all_sent[i] = 0;
      grad_done_sent[i] = 0;
      state_sent[i] = (c_opt[i] == 0);
      state_at[i] = start_at[i] + $urandom_range(1, 400);
      stepped[i] = 0;
      early[i] = (c_opt[i] == 1) && ($urandom_range(0, 1) == 1);
      redo[i] = (c_opt[i] == 1) && (c_cancel[i] == -1) && ($urandom_range(0, 2) == 0);
      redo_at[i] = $urandom_range(5, 150);
      restart_cycle[i] = -1;
      next_chunk[i] = 0;
      cancelled[i] = 0;
      row_done[i] = 0;
      written[i] = (c_cancel[i] != -1);
    end
    writing = -1;
    write_asked = 0;

    forever begin
      // Observe this cycle's transfers, which take effect at the next edge
      @(negedge clk);
      dw_took = dw_valid && dw_ready;
      if (ds_step_valid) begin
        int i = case_of_slot(ds_step_slot);
        checks++;
        if (i < 0 || !started[i]) fail($sformatf("step for idle slot %0d", ds_step_slot));
        else if (redo[i] || cycle == restart_cycle[i]) begin
          // A step of the first run of a restarted slot is dropped
        end
        else if (stepped[i]) fail($sformatf("second step for slot %0d", ds_step_slot));
        else if (c_cancel[i] == -2 && cancelled[i]) fail("step after a cancel in the gradient");
        else if (!grad_done_sent[i]) fail($sformatf("step for slot %0d before its gradient", ds_step_slot));
        else if (!row_ready[ds_step_slot]) fail($sformatf("slot %0d sends its step with row_ready low", ds_step_slot));
        else begin
          stepped[i] = 1;
          if (c_opt[i] == 1 && c_dim[i] == 1024 && cycle - grad_done_cycle[i] > step_wait_max)
            step_wait_max = cycle - grad_done_cycle[i];
        end
      end
      if (ds_done_valid) begin
        int i = case_of_slot(ds_done_slot);
        checks++;
        if (i < 0 || !stepped[i] || row_done[i]) fail($sformatf("row done out of turn, slot %0d", ds_done_slot));
        else if (cancelled[i]) fail($sformatf("row done for cancelled slot %0d", ds_done_slot));
        else if (next_chunk[i] != n_chunk[i]) fail("row done before the last chunk");
        else begin
          row_done[i] = 1;
          if (c_opt[i] == 1 && ds_done_state !== e_state[i])
            fail($sformatf("slot %0d state %08x, expected %08x", ds_done_slot, ds_done_state, e_state[i]));
        end
      end
      // A cancelled slot takes its chunks at once and says so
      if (cv_valid && cv_update && cv_case >= 0 && cancelled[cv_case] && cycle >= cancel_cycle[cv_case] + 2) begin
        checks++;
        if (!row_ready[c_slot[cv_case]]) fail($sformatf("cancelled slot %0d shows row_ready low", c_slot[cv_case]));
      end
      // A row chunk that comes before its step must wait for it
      if (cv_valid && cv_update && !cv_end && cv_case >= 0 && !stepped[cv_case] && !cancelled[cv_case]) begin
        if (cv_ready_update) begin
          fail($sformatf("chunk of slot %0d taken before its step", c_slot[cv_case]));
        end else if (row_ready[c_slot[cv_case]]) begin
          fail($sformatf("slot %0d shows row_ready while its chunk waits for the step", c_slot[cv_case]));
        end else begin
          early_wait_run++;
          if (early_wait_run > early_wait_max) early_wait_max = early_wait_run;
          if (early_wait_run == 1) early_chunks++;
        end
        ready_low_run = 0;
      end else if (cv_valid && cv_update && !cv_ready_update) begin
        early_wait_run = 0;
        ready_low_run++;
        if (ready_low_run > ready_low_max) ready_low_max = ready_low_run;
      end else begin
        early_wait_run = 0;
        ready_low_run = 0;
      end
      if (dw_valid && dw_ready) begin
        checks++;
        beats_checked++;
        if (writing < 0) fail("beat with no write");
        else if (out_index >= n_out[writing]) fail("beat past the row's end");
        else begin
          if (dw_strb !== o_strb[writing][out_index])
            fail($sformatf("slot %0d beat %0d strobe %016x, expected %016x", c_slot[writing], out_index, dw_strb, o_strb[writing][out_index]));
          for (int b = 0; b < 64; b++) begin
            if (o_strb[writing][out_index][b] && dw_data[8*b+:8] !== o_data[writing][out_index][8*b+:8]) begin
              fail($sformatf("slot %0d (fmt %0d dim %0d) beat %0d byte %0d is %02x, expected %02x", c_slot[writing], c_fmt[writing], c_dim[writing], out_index, b, dw_data[8*b+:8], o_data[writing][out_index][8*b+:8]));
              break;
            end
          end
          if (dw_last !== o_last[writing][out_index]) fail($sformatf("slot %0d beat %0d last %0d", c_slot[writing], out_index, dw_last));
        end
      end

      @(posedge clk);
      #1;
      cycle++;
      if (cycle - batch_start > max_cycles) begin
        fail($sformatf("batch %s stuck (watchdog at %0d cycles)", name, max_cycles));
        return;
      end

      // Apply last cycle's handshakes
      if (dw_took && writing >= 0) begin
        out_index++;
        if (out_index == n_out[writing]) begin
          written[writing] = 1;
          writing = -1;
        end
      end
      if (sd_write_valid && write_asked) begin
        sd_write_valid = 0;
      end
      if (cv_valid && (!cv_update || cv_took)) begin
        if (cv_update && !cv_end && cv_case >= 0) next_chunk[cv_case]++;
        cv_valid = 0;
      end

      // Defaults for this cycle
      sd_start_valid = 0;
      sd_grad_valid = 0;
      sd_grad_done_valid = 0;
      sd_state_valid = 0;
      sd_cancel_valid = 0;
      dw_ready = ($urandom_range(0, 99) < ready_pct);

      // Start
      for (int i = 0; i < n_cases; i++) begin
        if (!started[i] && cycle - batch_start >= start_at[i]) begin
          sd_start_valid = 1;
          sd_start_slot = c_slot[i];
          sd_start_job = c_job[i];
          sd_start_grad_offset = c_goff[i];
          sd_start_row_offset = c_roff[i];
          started[i] = 1;
          break;
        end
      end

      // Gradient done, a cycle or more after the slot's last beat
      for (int i = 0; i < n_cases; i++) begin
        if (grad_all_sent[i] && !grad_done_sent[i] && !cancelled[i] && $urandom_range(0, 3) == 0) begin
          sd_grad_done_valid = 1;
          sd_grad_done_slot = c_slot[i];
          grad_done_sent[i] = 1;
          grad_done_cycle[i] = cycle;
          break;
        end
      end

      // Gradient beats of the started slots, interleaved
      cands.delete();
      for (int i = 0; i < n_cases; i++)
        if (started[i] && next_grad[i] < n_grad[i] && !(sd_start_valid && sd_start_slot == c_slot[i]))
          cands.push_back(i);
      if (cands.size() > 0 && $urandom_range(0, 99) < 85) begin
        int i = cands[$urandom_range(0, cands.size() - 1)];
        sd_grad_valid = 1;
        sd_grad_slot = c_slot[i];
        sd_grad_beat = g_beat[i][next_grad[i]];
        sd_grad_data = g_data[i][next_grad[i]];
        next_grad[i]++;
        if (next_grad[i] == n_grad[i]) grad_all_sent[i] = 1;
        // A cancel half way through the gradient, with the rest still arriving
        if (c_cancel[i] == -2 && next_grad[i] == n_grad[i] / 2 && !cancelled[i]) begin
          sd_cancel_valid = 1;
          sd_cancel_slot = c_slot[i];
          cancelled[i] = 1;
          cancel_cycle[i] = cycle;
        end
      end

      // State words
      for (int i = 0; i < n_cases; i++) begin
        if (started[i] && !state_sent[i] && cycle - batch_start >= state_at[i] &&
            !(sd_start_valid && sd_start_slot == c_slot[i])) begin
          sd_state_valid = 1;
          sd_state_slot = c_slot[i];
          // The first run of a restarted slot gets another state word, so a
          // step left over from it gives a wrong row
          sd_state_value = !redo[i] ? c_state[i] : (c_state[i] == 32'h3F800000) ? 32'h40000000 : 32'h3F800000;
          state_sent[i] = 1;
          state_cycle[i] = cycle;
          break;
        end
      end

      // Cancel and restart, timed to meet the slot's sum, fold or step
      for (int i = 0; i < n_cases; i++) begin
        if (redo[i] && grad_done_sent[i] && state_sent[i] && cycle - grad_done_cycle[i] >= redo_at[i] &&
            cycle - state_cycle[i] >= redo_at[i] &&
            !sd_cancel_valid && !(sd_start_valid && sd_start_slot == c_slot[i])) begin
          sd_cancel_valid = 1;
          sd_cancel_slot = c_slot[i];
          redo[i] = 0;
          restart_cycle[i] = cycle;
          restarts++;
          started[i] = 0;
          start_at[i] = int'(cycle - batch_start) + $urandom_range(1, 4);
          state_at[i] = start_at[i] + $urandom_range(1, 100);
          next_grad[i] = 0;
          grad_all_sent[i] = 0;
          grad_done_sent[i] = 0;
          state_sent[i] = 0;
          stepped[i] = 0;
          break;
        end
      end

      // Row chunks, cv_end transfers and gather traffic
      if (!cv_valid) begin
        cands.delete();
        for (int i = 0; i < n_cases; i++)
          if (!redo[i] && (stepped[i] || (early[i] && grad_done_sent[i] && state_sent[i])) && next_chunk[i] < n_chunk[i])
            cands.push_back(i);
        cv_case = -1;
        junk = {64{$urandom()}};
        if ($urandom_range(0, 99) < 4) begin
          cv_valid = 1;
          cv_update = 1;
          cv_end = 1;
          cv_uslot = $urandom_range(0, SLOTS - 1);
          cv_data = junk;
          cv_mask = '0;
          cv_first = 0;
          cv_last = 0;
          end_transfers++;
        end else if ($urandom_range(0, 99) < 4) begin
          cv_valid = 1;
          cv_update = 0;
          cv_end = 0;
          cv_uslot = $urandom_range(0, SLOTS - 1);
          cv_data = junk;
          cv_mask = '1;
          cv_first = 1;
          cv_last = 1;
          gather_transfers++;
        end else if (cands.size() > 0 && $urandom_range(0, 99) < 80) begin
          int i = cands[$urandom_range(0, cands.size() - 1)];
          int k = next_chunk[i];
          if (c_cancel[i] >= 0 && k == c_cancel[i] && !cancelled[i] && !sd_cancel_valid) begin
            sd_cancel_valid = 1;
            sd_cancel_slot = c_slot[i];
            cancelled[i] = 1;
            cancel_cycle[i] = cycle;
          end else begin
            cv_valid = 1;
            cv_update = 1;
            cv_end = 0;
            cv_uslot = c_slot[i];
            cv_group = k_group[i][k];
            cv_mask = k_mask[i][k];
            cv_first = k_first[i][k];
            cv_last = k_last[i][k];
            cv_data = k_data[i][k];
            cv_case = i;
          end
        end
      end

      // Write-out, one row at a time
      if (writing < 0 && !sd_write_valid) begin
        cands.delete();
        for (int i = 0; i < n_cases; i++)
          if (row_done[i] && !written[i]) cands.push_back(i);
        if (cands.size() > 0 && $urandom_range(0, 99) < 50) begin
          writing = cands[$urandom_range(0, cands.size() - 1)];
          out_index = 0;
          sd_write_valid = 1;
          sd_write_slot = c_slot[writing];
          write_asked = 0;
        end
      end

      all_done = 1;
      for (int i = 0; i < n_cases; i++) if (!case_finished(i)) all_done = 0;
      if (all_done && !cv_valid && writing < 0) begin
        $display("batch %s: %0d slots in %0d cycles", name, n_cases, cycle - batch_start);
        repeat (4) @(posedge clk);
        job_valid <= '0;
        return;
      end
    end
  endtask

  always @(negedge clk) begin
    cv_took <= cv_valid && cv_update && cv_ready_update;
    if (sd_write_valid && sd_write_ready) write_asked <= 1;
  end

  initial begin
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors");
    void'($urandom(seed));
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vectors);

    jctx_valid = 0;
    jctx_job = 0;
    jctx_info = '0;
    job_valid <= '0;
    sd_start_valid = 0;
    sd_grad_valid = 0;
    sd_grad_done_valid = 0;
    sd_state_valid = 0;
    cv_valid = 0;
    cv_update = 0;
    cv_end = 0;
    sd_write_valid = 0;
    dw_ready = 0;
    sd_cancel_valid = 0;
    sd_start_slot = 0;
    sd_start_job = 0;
    sd_start_grad_offset = 0;
    sd_start_row_offset = 0;
    sd_grad_slot = 0;
    sd_grad_beat = 0;
    sd_grad_data = 0;
    sd_grad_done_slot = 0;
    sd_state_slot = 0;
    sd_state_value = 0;
    cv_uslot = 0;
    cv_group = 0;
    cv_mask = 0;
    cv_first = 0;
    cv_last = 0;
    cv_data = 0;
    sd_write_slot = 0;
    sd_cancel_slot = 0;

    repeat (5) @(posedge clk);
    #1 rst_n = 1;

    while (read_batch(name) && errors == 0) run_batch(name);

    $display("checks %0d beats %0d cv_end %0d gather %0d longest cv_ready low %0d cycles, longest Adagrad dim 1024 step %0d cycles, chunks before their step %0d (longest wait %0d cycles), slots restarted after their gradient %0d",
             checks, beats_checked, end_transfers, gather_transfers, ready_low_max, step_wait_max,
             early_chunks, early_wait_max, restarts);
    if (early_chunks == 0) fail("no row chunk arrived before its step");
    if (restarts == 0) fail("no slot was restarted after its gradient");
    if (errors == 0 && checks > 0) $display("1 passed");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
