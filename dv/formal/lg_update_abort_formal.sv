`include "lg_defines.vh"

// Abort progress of lg_update_ctl at a small size: 4 jobs (queues 0 and 1),
// all eight slots and four contexts, FP32 rows of dimension 16 (one beat) and
// up to MAX_INDICES indices per job. A job's fields are written into the job
// context when it is admitted and stay fixed until it is done. The data half
// is left out and its outputs are free. Queue 0 is aborted once at a free
// time, and ABORT_BOUND cycles later the unit holds no slot, hazard, context
// or front end of it.
module lg_update_abort_formal #(
    parameter MEM_BOUND   = 4,
    parameter SINK_BOUND  = 2,
    parameter ABORT_BOUND = 64,
    parameter MAX_INDICES = 3
) (
    input wire        clk,
    input wire        rst_n,
    input wire        abort,
    input wire        admit,
    input wire [ 1:0] admit_job,
    input wire [ 1:0] admit_count,
    input wire        admit_adagrad,
    input wire [ 1:0] admit_oob,
    input wire        ujob_valid,
    input wire [ 1:0] ujob_job,
    input wire        su_ready_free,
    input wire        sr_go,
    input wire [ 1:0] sr_resp,
    input wire [31:0] sr_indices,
    input wire        ul_ready_free,
    input wire        take_go,
    input wire        deliver_go,
    input wire        deliver_error,
    input wire        cv_ready_free,
    input wire [ 7:0] haz_write_ok_free,
    input wire        ds_step_valid,
    input wire [ 2:0] ds_step_slot,
    input wire        ds_done_valid,
    input wire [ 2:0] ds_done_slot,
    input wire        sd_write_ready_free,
    input wire        dw_valid_free,
    input wire        uw_ready_free,
    input wire        uw_done_go,
    input wire [ 1:0] uw_done_resp,
    input wire        uinv_ready_free,
    input wire        ue_ready_free,
    input wire        ue_done_go
);

  localparam JOBS = 4;
  localparam JOB_W = 2;
  localparam SLOTS = `LG_NUM_USLOTS;
  localparam SLOT_W = `LG_USLOT_W;
  localparam READS = 4;

  // Admission. A free slot is written with the job's fields and stays
  // valid until the unit reports the job done. Queue 0 admits nothing after
  // its abort.
  reg [JOBS-1:0] job_valid;
  reg [JOBS-1:0] job_offered;
  reg aborted;
  wire ujob_ready;
  wire ujob_done_valid;
  wire [JOB_W-1:0] ujob_done_job;
  wire admit_now = rst_n && admit && !job_valid[admit_job] && !(aborted && admit_job[1] == 1'b0);
  integer j;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid   <= {JOBS{1'b0}};
      job_offered <= {JOBS{1'b0}};
    end else begin
      if (ujob_done_valid) begin
        job_valid[ujob_done_job]   <= 1'b0;
        job_offered[ujob_done_job] <= 1'b0;
      end
      if (admit_now) job_valid[admit_job] <= 1'b1;
      if (ujob_valid && ujob_ready) job_offered[ujob_job] <= 1'b1;
    end
  end

  // Job fields: FP32 rows of 64 bytes at stride 64 in a table of 3 rows
  reg [`LG_XU_W-1:0] jctx_info;

  always @(*) begin
    jctx_info = {`LG_XU_W{1'b0}};
    jctx_info[`LG_XU_NUM_IDX+:32] = {30'd0, admit_count};
    jctx_info[`LG_XU_OPT] = admit_adagrad;
    jctx_info[`LG_XU_OOB+:2] = admit_oob;
    jctx_info[`LG_XU_PAD+:64] = {64{1'b1}};
    jctx_info[`LG_XU_TBL_ROWS+:`LG_ROWS_W] = 3;
    jctx_info[`LG_XU_TBL_DIM+:`LG_DIM_W] = 16;
    jctx_info[`LG_XU_TBL_FMT+:`LG_FMT_W] = `LG_FMT_FP32;
    jctx_info[`LG_XU_TBL_STRIDE+:32] = 64;
    jctx_info[`LG_XU_STATE_BASE+:64] = 64'h1000;
    jctx_info[`LG_XU_GRAD_BASE+:64] = 64'h2000;
  end

  // Index beats: sixteen 32-bit indices of 0 to 3, where 3 is out of range
  reg [`LG_DATA_W-1:0] sr_data;

  always @(*) begin
    for (j = 0; j < 16; j = j + 1) sr_data[j*32+:32] = {30'd0, sr_indices[j*2+:2]};
  end

  // Abort of queue 0, once, and the level lg_reconf keeps up after it
  wire abort_now = rst_n && abort && !aborted;
  wire [`LG_NUM_QUEUES-1:0] abort_mask = {{(`LG_NUM_QUEUES - 1) {1'b0}}, 1'b1};
  wire [`LG_NUM_QUEUES-1:0] abort_active = {{(`LG_NUM_QUEUES - 1) {1'b0}}, aborted};

  // Unit ports
  wire [`LG_NUM_QUEUES-1:0] update_q_busy;
  wire su_req_valid;
  wire su_req_ready;
  wire [`LG_BEATS_W-1:0] su_req_beats;
  wire [`LG_SR_TAG_W-1:0] su_req_tag;
  wire sr_valid;
  wire [`LG_SR_TAG_W-1:0] sr_tag;
  wire sr_last;
  wire ul_valid;
  wire ul_ready;
  wire [SLOT_W-1:0] ul_slot;
  wire haz_take_valid;
  wire [SLOT_W-1:0] haz_take_slot;
  wire [SLOTS-1:0] haz_write_ok;
  wire cv_valid;
  wire [SLOT_W-1:0] cv_uslot;
  wire cv_ready_update;
  wire uw_valid;
  wire uw_ready;
  wire uw_last;
  wire uw_done_valid;
  wire uinv_valid;
  wire uinv_ready;
  wire ue_valid;
  wire ue_ready;
  wire ue_done_valid;
  wire sd_write_valid;
  wire sd_write_ready;
  wire dw_ready;
  wire dw_valid;

  lg_update_ctl #(
      .NUM_JOBS(JOBS),
      .JOB_W   (JOB_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jctx_valid          (admit_now),
      .jctx_job            (admit_job),
      .jctx_info           (jctx_info),
      .job_valid           (job_valid),
      .abort_valid         (abort_now),
      .abort_mask          (abort_mask),
      .abort_active        (abort_active),
      .update_q_busy       (update_q_busy),
      .haz_take_valid      (haz_take_valid),
      .haz_take_slot       (haz_take_slot),
      .haz_write_ok        (haz_write_ok),
      .haz_release_valid   (),
      .haz_release_slot    (),
      .ujob_valid          (ujob_valid),
      .ujob_ready          (ujob_ready),
      .ujob_job            (ujob_job),
      .ujob_done_valid     (ujob_done_valid),
      .ujob_done_job       (ujob_done_job),
      .ujob_done_status    (),
      .ujob_done_count     (),
      .ujob_done_errors    (),
      .su_req_valid        (su_req_valid),
      .su_req_ready        (su_req_ready),
      .su_req_addr         (),
      .su_req_beats        (su_req_beats),
      .su_req_tag          (su_req_tag),
      .su_req_queue        (),
      .sr_valid            (sr_valid),
      .sr_client           (`LG_SR_UPDATE),
      .sr_tag              (sr_tag),
      .sr_data             (sr_data),
      .sr_resp             (sr_resp),
      .sr_last             (sr_last),
      .ul_valid            (ul_valid),
      .ul_ready            (ul_ready),
      .ul_slot             (ul_slot),
      .ul_job              (),
      .ul_table            (),
      .ul_gen_slot         (),
      .ul_row              (),
      .ul_beats            (),
      .cv_valid            (cv_valid),
      .cv_update           (1'b1),
      .cv_uslot            (cv_uslot),
      .cv_last             (!deliver_error),
      .cv_end              (deliver_error),
      .cv_resp             (deliver_error ? 2'b10 : 2'b00),
      .cv_ready_update     (cv_ready_update),
      .uw_valid            (uw_valid),
      .uw_ready            (uw_ready),
      .uw_addr             (),
      .uw_beats            (),
      .uw_data             (),
      .uw_strb             (),
      .uw_last             (uw_last),
      .uw_done_valid       (uw_done_valid),
      .uw_done_resp        (uw_done_resp),
      .uinv_valid          (uinv_valid),
      .uinv_ready          (uinv_ready),
      .uinv_table          (),
      .uinv_slot           (),
      .uinv_row            (),
      .ue_valid            (ue_valid),
      .ue_ready            (ue_ready),
      .ue_job              (),
      .ue_pos              (),
      .ue_cause            (),
      .ue_resp             (),
      .ue_done_valid       (ue_done_valid),
      .ue_done_resp        (2'b00),
      .sd_start_valid      (),
      .sd_start_slot       (),
      .sd_start_job        (),
      .sd_start_grad_offset(),
      .sd_start_row_offset (),
      .sd_grad_valid       (),
      .sd_grad_slot        (),
      .sd_grad_beat        (),
      .sd_grad_data        (),
      .sd_grad_done_valid  (),
      .sd_grad_done_slot   (),
      .sd_state_valid      (),
      .sd_state_slot       (),
      .sd_state_value      (),
      .ds_step_valid       (ds_step_valid),
      .ds_step_slot        (ds_step_slot),
      .ds_done_valid       (ds_done_valid),
      .ds_done_slot        (ds_done_slot),
      .ds_done_state       (32'd0),
      .sd_write_valid      (sd_write_valid),
      .sd_write_ready      (sd_write_ready),
      .sd_write_slot       (),
      .dw_valid            (dw_valid),
      .dw_ready            (dw_ready),
      .dw_data             ({`LG_DATA_W{1'b0}}),
      .dw_strb             ({`LG_STRB_W{1'b1}}),
      .dw_last             (1'b1),
      .sd_cancel_valid     (),
      .sd_cancel_slot      ()
  );

  // Reset in the first cycle only
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
    if (reset_seen) assume (rst_n);
  end

  // Ready signals low for at most SINK_BOUND - 1 cycles in a row
  reg [7:0] su_wait;
  reg [7:0] ul_wait;
  reg [7:0] cv_wait;
  reg [7:0] ok_wait;
  reg [7:0] sdw_wait;
  reg [7:0] dw_wait;
  reg [7:0] uw_wait;
  reg [7:0] inv_wait;
  reg [7:0] ue_wait;
  wire su_forced = su_wait >= SINK_BOUND - 1;

  assign ul_ready = ul_ready_free || ul_wait >= SINK_BOUND - 1;
  assign cv_ready_update = cv_ready_free || cv_wait >= SINK_BOUND - 1;
  assign haz_write_ok = ok_wait >= SINK_BOUND - 1 ? {SLOTS{1'b1}} : haz_write_ok_free;
  assign sd_write_ready = sd_write_ready_free || sdw_wait >= SINK_BOUND - 1;
  assign dw_valid = dw_valid_free || dw_wait >= SINK_BOUND - 1;
  assign uw_ready = uw_ready_free || uw_wait >= SINK_BOUND - 1;
  assign uinv_ready = uinv_ready_free || inv_wait >= SINK_BOUND - 1;
  assign ue_ready = ue_ready_free || ue_wait >= SINK_BOUND - 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      su_wait  <= 8'd0;
      ul_wait  <= 8'd0;
      cv_wait  <= 8'd0;
      ok_wait  <= 8'd0;
      sdw_wait <= 8'd0;
      dw_wait  <= 8'd0;
      uw_wait  <= 8'd0;
      inv_wait <= 8'd0;
      ue_wait  <= 8'd0;
    end else begin
      su_wait  <= (su_req_valid && !su_req_ready) ? su_wait + 8'd1 : 8'd0;
      ul_wait  <= (ul_valid && !ul_ready) ? ul_wait + 8'd1 : 8'd0;
      cv_wait  <= (cv_valid && !cv_ready_update) ? cv_wait + 8'd1 : 8'd0;
      ok_wait  <= (haz_write_ok != {SLOTS{1'b1}}) ? ok_wait + 8'd1 : 8'd0;
      sdw_wait <= (sd_write_valid && !sd_write_ready) ? sdw_wait + 8'd1 : 8'd0;
      dw_wait  <= (dw_ready && !dw_valid) ? dw_wait + 8'd1 : 8'd0;
      uw_wait  <= (uw_valid && !uw_ready) ? uw_wait + 8'd1 : 8'd0;
      inv_wait <= (uinv_valid && !uinv_ready) ? inv_wait + 8'd1 : 8'd0;
      ue_wait  <= (ue_valid && !ue_ready) ? ue_wait + 8'd1 : 8'd0;
    end
  end

  // Stream reads. The memory takes a request when it has room for it, and
  // answers the oldest one in order, each beat within MEM_BOUND cycles.
  reg [`LG_SR_TAG_W-1:0] read_tag[0:READS-1];
  reg [`LG_BEATS_W-1:0] read_beats[0:READS-1];
  reg [1:0] read_head;
  reg [1:0] read_tail;
  reg [2:0] read_count;
  reg [`LG_BEATS_W-1:0] read_beat;
  reg [7:0] sr_wait;
  wire read_room = read_count != READS;
  wire su_take = su_req_valid && su_req_ready;

  assign su_req_ready = read_room && (su_ready_free || su_forced);
  assign sr_valid = read_count != 3'd0 && (sr_go || sr_wait >= MEM_BOUND - 1);
  assign sr_tag = read_tag[read_head];
  assign sr_last = read_beat + 1'b1 == read_beats[read_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head  <= 2'd0;
      read_tail  <= 2'd0;
      read_count <= 3'd0;
      read_beat  <= {`LG_BEATS_W{1'b0}};
      sr_wait    <= 8'd0;
    end else begin
      if (su_take) begin
        read_tag[read_tail]   <= su_req_tag;
        read_beats[read_tail] <= su_req_beats;
        read_tail             <= read_tail + 2'd1;
      end
      if (sr_valid) begin
        read_beat <= sr_last ? {`LG_BEATS_W{1'b0}} : read_beat + 1'b1;
        if (sr_last) read_head <= read_head + 2'd1;
      end
      read_count <= read_count + {2'd0, su_take} - {2'd0, sr_valid && sr_last};
      sr_wait    <= (read_count != 3'd0 && !sr_valid) ? sr_wait + 8'd1 : 8'd0;
    end
  end

  // Lookups. The tracker takes the write hazard of each lookup in order
  // within MEM_BOUND cycles and then delivers the row (or its read error)
  // within MEM_BOUND cycles, also in order.
  reg [SLOT_W-1:0] look_slot[0:SLOTS-1];
  reg [SLOT_W-1:0] look_head;
  reg [SLOT_W-1:0] look_tail;
  reg [SLOT_W:0] look_count;
  reg [SLOT_W:0] take_count;
  reg [SLOT_W-1:0] take_head;
  reg [7:0] take_wait;
  reg [7:0] deliver_wait;
  wire ul_take = ul_valid && ul_ready;
  wire take_due = take_count != {(SLOT_W + 1) {1'b0}};
  wire deliver_due = look_count != take_count;
  wire cv_take = cv_valid && cv_ready_update;

  assign haz_take_valid = take_due && (take_go || take_wait >= MEM_BOUND - 1);
  assign haz_take_slot = look_slot[take_head];
  assign cv_valid = deliver_due && (deliver_go || deliver_wait >= MEM_BOUND - 1 || cv_wait != 8'd0);
  assign cv_uslot = look_slot[look_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      look_head    <= {SLOT_W{1'b0}};
      look_tail    <= {SLOT_W{1'b0}};
      look_count   <= {(SLOT_W + 1) {1'b0}};
      take_count   <= {(SLOT_W + 1) {1'b0}};
      take_head    <= {SLOT_W{1'b0}};
      take_wait    <= 8'd0;
      deliver_wait <= 8'd0;
    end else begin
      if (ul_take) begin
        look_slot[look_tail] <= ul_slot;
        look_tail            <= look_tail + 1'b1;
      end
      if (haz_take_valid) take_head <= take_head + 1'b1;
      if (cv_take) look_head <= look_head + 1'b1;
      look_count <= look_count + {{SLOT_W{1'b0}}, ul_take} - {{SLOT_W{1'b0}}, cv_take};
      take_count <= take_count + {{SLOT_W{1'b0}}, ul_take} - {{SLOT_W{1'b0}}, haz_take_valid};
      take_wait <= (take_due && !haz_take_valid) ? take_wait + 8'd1 : 8'd0;
      deliver_wait <= (deliver_due && !cv_valid) ? deliver_wait + 8'd1 : 8'd0;
    end
  end

  // Write responses, one a burst, in order within MEM_BOUND cycles
  reg [3:0] burst_count;
  reg [7:0] uw_done_wait;
  wire burst_sent = uw_valid && uw_ready && uw_last;

  assign uw_done_valid = burst_count != 4'd0 && (uw_done_go || uw_done_wait >= MEM_BOUND - 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_count  <= 4'd0;
      uw_done_wait <= 8'd0;
    end else begin
      burst_count  <= burst_count + {3'd0, burst_sent} - {3'd0, uw_done_valid};
      uw_done_wait <= (burst_count != 4'd0 && !uw_done_valid) ? uw_done_wait + 8'd1 : 8'd0;
    end
  end

  // Error record writes, answered in order within MEM_BOUND cycles
  reg [4:0] record_count;
  reg [7:0] ue_done_wait;
  wire record_sent = ue_valid && ue_ready;

  assign ue_done_valid = record_count != 5'd0 && (ue_done_go || ue_done_wait >= MEM_BOUND - 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      record_count <= 5'd0;
      ue_done_wait <= 8'd0;
    end else begin
      record_count <= record_count + {4'd0, record_sent} - {4'd0, ue_done_valid};
      ue_done_wait <= (record_count != 5'd0 && !ue_done_valid) ? ue_done_wait + 8'd1 : 8'd0;
    end
  end

  // What lg_queue and the data half promise. A job is offered once, while it
  // is valid, and no job of queue 0 after the cycle of its abort. A job has at
  // most MAX_INDICES indices, and the data half reports only on busy slots.
  always @(*) begin
    if (reset_seen) begin
      if (ujob_valid) assume (job_valid[ujob_job] && !job_offered[ujob_job]);
      if (ujob_valid && aborted) assume (ujob_job[1] == 1'b1);
      if (admit) assume (admit_count <= MAX_INDICES);
      if (ds_step_valid) assume (u_dut.u_slots.busy_reg[ds_step_slot]);
      if (ds_done_valid) assume (u_dut.u_slots.busy_reg[ds_done_slot]);
    end
  end

  // Cycles since the abort
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n || !aborted) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
    if (!rst_n) aborted <= 1'b0;
    else if (abort_now) aborted <= 1'b1;
  end

  // Resources of queue 0
  reg slot_held;
  reg hazard_held;
  reg context_held;
  reg lookup_held;
  reg write_held;
  integer s;

  always @(*) begin
    slot_held   = 1'b0;
    hazard_held = 1'b0;
    lookup_held = 1'b0;
    write_held  = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (u_dut.u_slots.busy_reg[s] && u_dut.u_slots.job_reg[s][JOB_W-1] == 1'b0) begin
        slot_held = 1'b1;
        if (u_dut.u_slots.taken_reg[s] && !u_dut.u_slots.released_reg[s]) hazard_held = 1'b1;
        if (u_dut.u_slots.lookup_sent_reg[s]) lookup_held = 1'b1;
        if (u_dut.u_slots.write_started_reg[s] && !u_dut.u_slots.released_reg[s])
          write_held = 1'b1;
      end
    end
    context_held = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      if (u_dut.u_jobs.active_reg[s] && u_dut.u_jobs.job_reg[s][JOB_W-1] == 1'b0)
        context_held = 1'b1;
    end
  end

  // Progress
  always @(*) begin
    if (reset_seen && aborted && since >= ABORT_BOUND) begin
      assert (!slot_held);
      assert (!hazard_held);
      assert (!context_held);
      assert (!update_q_busy[0]);
    end
  end

  // Reachability
  always @(*) begin
    if (reset_seen) begin
      cover (abort_now && slot_held);
      cover (abort_now && slot_held && context_held && lookup_held);
      cover (aborted && since == 8'd4 && hazard_held);
      cover (abort_now && write_held);
      cover (aborted && since == ABORT_BOUND);
    end
  end

endmodule
