// Window, delivery and release rules of lg_assemble
module lg_assemble_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          frm_valid,
    input logic [   2:0] frm_lane,
    input logic          frm_bank,
    input logic          win_valid,
    input logic [   2:0] win_lane,
    input logic [   5:0] win_slot,
    input logic          win_end,
    input logic          wk_valid,
    input logic          wk_ready,
    input logic [  10:0] wk_waiter,
    input logic [   8:0] wk_entry,
    input logic          dd_valid,
    input logic [   8:0] dd_entry,
    input logic          upd_pending,
    input logic [   7:0] win_retire,
    input logic [   7:0] lane_stop,
    input logic [  15:0] lane_bank_idle,
    input logic          drop_pending,
    input logic [   7:0] lane_drop,
    input logic          ld_valid,
    input logic          ld_ready,
    input logic [  11:0] ld_payload,
    input logic          dl_valid,
    input logic          dl_ready,
    input logic          dl_update,
    input logic [   2:0] dl_lane,
    input logic [   3:0] dl_group,
    input logic          dl_half,
    input logic          dl_end,
    input logic [   2:0] dl_cause,
    input logic [1247:0] dl_payload,
    input logic [ 255:0] acc_busy,
    input logic          issue_fire,
    input logic          issue_row,
    input logic [   7:0] issue_key,
    input logic          land_push_0,
    input logic          land_room_0,
    input logic          land_push_1,
    input logic          land_room_1
);

  localparam int LOOP_CYCLES = 4;
  localparam logic [2:0] EC_ROW_READ = 3'd3;

  // Shadows: open slots per lane in opening order, walks and releases per
  // entry, the last delivery cycle of every (lane, group, half)
  int     open_slots[8][$];
  int     walked[512];
  int     released[512];
  longint last_use[256];
  longint cycle;
  bit     ended[8];
  bit     bank[8];
  int     unwalked[8][2];

  int     walked_total_reg;
  int     released_total_reg;
  int     open_count_reg[8];
  bit     slot_reused_reg;
  bit     over_retired_reg;
  bit     over_released_reg;
  bit     after_end_reg;
  bit     too_close_reg;
  bit     walk_unopened_reg;
  int     unwalked_reg[8][2];

  wire    dl_take = dl_valid && dl_ready;

  always @(posedge clk) begin
    int walked_total;
    int released_total;
    bit slot_reused;
    bit over_retired;
    bit over_released;
    bit after_end;
    bit too_close;
    bit walk_unopened;
    int key;

    walked_total = walked_total_reg;
    released_total = released_total_reg;
    slot_reused = 1'b0;
    over_retired = 1'b0;
    over_released = 1'b0;
    after_end = 1'b0;
    too_close = 1'b0;
    walk_unopened = 1'b0;
    cycle++;
    if (!rst_n) begin
      for (int l = 0; l < 8; l++) begin
        open_slots[l].delete();
        ended[l] = 1'b0;
        bank[l] = 1'b0;
        unwalked[l][0] = 0;
        unwalked[l][1] = 0;
      end
      for (int e = 0; e < 512; e++) begin
        walked[e]   = 0;
        released[e] = 0;
      end
      for (int k = 0; k < 256; k++) last_use[k] = -100;
      walked_total = 0;
      released_total = 0;
    end else begin
      // Retire before open, as the window does. A frame empties the window.
      for (int l = 0; l < 8; l++) begin
        if (win_retire[l]) begin
          if (open_slots[l].size() == 0) over_retired = 1'b1;
          else void'(open_slots[l].pop_front());
        end
      end
      if (frm_valid) begin
        open_slots[frm_lane].delete();
        bank[frm_lane] = frm_bank;
      end
      if (win_valid && !win_end) unwalked[win_lane][bank[win_lane]]++;
      if (wk_valid && wk_ready && !wk_waiter[10]) begin
        if (unwalked[wk_waiter[9:7]][wk_waiter[6]] == 0) walk_unopened = 1'b1;
        else unwalked[wk_waiter[9:7]][wk_waiter[6]]--;
      end
      if (win_valid) begin
        foreach (open_slots[win_lane][k]) begin
          if (open_slots[win_lane][k] == int'(win_slot)) slot_reused = 1'b1;
        end
        open_slots[win_lane].push_back(int'(win_slot));
      end
      if (wk_valid && wk_ready) begin
        walked[wk_entry]++;
        walked_total++;
      end
      if (dd_valid) begin
        if (released[dd_entry] >= walked[dd_entry]) over_released = 1'b1;
        released[dd_entry]++;
        released_total++;
      end
      // Update rows belong to no lane and never enter the accumulate loop
      if (dl_take && !dl_update) begin
        if (ended[dl_lane]) after_end = 1'b1;
        if (dl_end) begin
          ended[dl_lane] = 1'b1;
        end else begin
          key = int'({dl_lane, dl_group, dl_half});
          if (cycle - last_use[key] < longint'(LOOP_CYCLES)) too_close = 1'b1;
          last_use[key] = cycle;
        end
      end
      if (frm_valid) ended[frm_lane] = 1'b0;
    end

    walked_total_reg <= walked_total;
    released_total_reg <= released_total;
    for (int l = 0; l < 8; l++) open_count_reg[l] <= open_slots[l].size();
    slot_reused_reg <= slot_reused;
    over_retired_reg <= over_retired;
    over_released_reg <= over_released;
    after_end_reg <= after_end;
    too_close_reg <= too_close;
    walk_unopened_reg <= walk_unopened;
    unwalked_reg <= unwalked;
  end

  wire quiet = (&lane_bank_idle) && !upd_pending && !drop_pending && !dd_valid && !wk_valid;

  // Handshakes
  a_dl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_valid && !dl_ready |=> dl_valid && $stable({dl_lane, dl_group, dl_half, dl_end, dl_cause, dl_payload}))
  else $error("assemble: dl_* changed or dropped while stalled");

  a_ld_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ld_valid && !ld_ready |=> ld_valid && $stable(ld_payload))
  else $error("assemble: ld_* changed or dropped while stalled");

  a_land_room_0 :
  assert property (@(posedge clk) disable iff (!rst_n) land_push_0 |-> land_room_0)
  else $error("assemble: the port 0 landing FIFO refused a beat");

  a_land_room_1 :
  assert property (@(posedge clk) disable iff (!rst_n) land_push_1 |-> land_room_1)
  else $error("assemble: the port 1 landing FIFO refused a beat");

  // Windows
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_reused_reg)
  else $error("assemble: window slot opened twice");

  a_retire_opened :
  assert property (@(posedge clk) disable iff (!rst_n) !over_retired_reg)
  else $error("assemble: win_retire without an open slot");

  generate
    for (genvar l = 0; l < 8; l++) begin : g_lane
      for (genvar k = 0; k < 2; k++) begin : g_bank
        a_bank_idle :
        assert property (@(posedge clk) disable iff (!rst_n)
          lane_bank_idle[2*l+k] |-> unwalked_reg[l][k] == 0)
        else $error("assemble: lane %0d bank %0d idle with %0d waiters unwalked", l, k, unwalked_reg[l][k]);
      end

      // A draining lane leaves slots open whose walks are dropped later
      a_idle_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_bank_idle[2*l] && lane_bank_idle[2*l+1] |-> open_count_reg[l] == 0 || lane_drop[l])
      else $error("assemble: lane %0d idle with open slots", l);

      // A lane is never framed onto a bank with waiters still to be walked
      a_frame_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_valid && frm_lane == l |-> unwalked_reg[l][frm_bank] == 0)
      else $error("assemble: lane %0d framed onto bank %0d before it was idle", l, frm_bank);

      a_window_size :
      assert property (@(posedge clk) disable iff (!rst_n) open_count_reg[l] <= 64)
      else $error("assemble: lane %0d holds more than 64 slots", l);

      a_stop_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
        $rose(lane_stop[l]) |-> !(lane_bank_idle[2*l] && lane_bank_idle[2*l+1]))
      else $error("assemble: lane %0d stopped while idle", l);

      a_stop_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_stop[l] && !(frm_valid && frm_lane == l) |=> lane_stop[l])
      else $error("assemble: lane %0d stop dropped before the lane was framed again", l);

      a_stop_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_valid && frm_lane == l |=> !lane_stop[l])
      else $error("assemble: lane %0d still stopped after framing", l);
    end
  endgenerate

  a_row_error_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_take && dl_end && !dl_update && dl_cause == EC_ROW_READ |-> lane_stop[dl_lane])
  else $error("assemble: row-read end on lane %0d without lane_stop", dl_lane);

  // Delivery
  a_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) !after_end_reg)
  else $error("assemble: delivery on a lane after its bag ended");

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !too_close_reg)
  else $error("assemble: one (lane, group, half) delivered twice within the accumulate loop");

  a_acc_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_fire && issue_row |-> !acc_busy[issue_key])
  else $error("assemble: chunk issued for a busy (lane, group, half) %0d", issue_key);

  // Releases
  a_walk_opened :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_unopened_reg)
  else $error("assemble: lane waiter walked with no slot of its bank open");

  a_release_walked :
  assert property (@(posedge clk) disable iff (!rst_n) !over_released_reg)
  else $error("assemble: dd for an entry beyond its walked waiters");

  a_release_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet && $past(quiet) && $past(rst_n) |-> walked_total_reg == released_total_reg)
  else $error("assemble: quiet with %0d walked waiters and %0d releases", walked_total_reg, released_total_reg);

endmodule

bind lg_assemble lg_assemble_checker u_assemble_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .frm_valid  (frm_valid),
    .frm_lane   (frm_lane),
    .frm_bank   (frm_bank),
    .win_valid  (win_valid),
    .win_lane   (win_lane),
    .win_slot   (win_slot),
    .win_end    (win_end),
    .wk_valid   (wk_valid),
    .wk_ready   (wk_ready),
    .wk_waiter  (wk_waiter),
    .wk_entry   (wk_entry),
    .dd_valid   (dd_valid),
    .dd_entry   (dd_entry),
    .upd_pending(u_window.update_valid || u_window.s1_update_reg || u_deliver.ctx_valid_reg[8]
                 || (u_deliver.s3_valid_reg && u_deliver.s3_update)),
    .win_retire (win_retire),
    .lane_stop  (lane_stop),
    .lane_bank_idle(lane_bank_idle),
    .drop_pending(u_window.drop_valid),
    .lane_drop  (u_window.lane_drop_reg),
    .ld_valid   (ld_valid),
    .ld_ready   (ld_ready),
    .ld_payload ({ld_entry, ld_error, ld_resp}),
    .dl_valid   (dl_valid),
    .dl_ready   (dl_ready),
    .dl_update  (dl_update),
    .dl_lane    (dl_lane),
    .dl_group   (dl_group),
    .dl_half    (dl_half),
    .dl_end     (dl_end),
    .dl_cause   (dl_cause),
    .dl_payload ({dl_uslot, dl_job, dl_mask, dl_first, dl_last, dl_fmt, dl_data, dl_weight, dl_scale, dl_bias,
                  dl_count, dl_resp, dl_pos}),
    .acc_busy   (acc_busy),
    .issue_fire (u_deliver.issue_fire),
    .issue_row  (u_deliver.pick_row && !u_deliver.issue_lane[3]),
    .issue_key  ({u_deliver.issue_lane[2:0], u_deliver.pick_key}),
    .land_push_0(l0_valid),
    .land_room_0(u_land.u_fifo0.s_ready),
    .land_push_1(l1_valid),
    .land_room_1(u_land.u_fifo1.s_ready)
);
