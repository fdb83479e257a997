`include "lg_defines.vh"

// Ordering, hazard and handshake rules of the update unit's control half.
// The checker keeps its own slot ages, liveness, takes and write accounting
// from the unit's messages and compares the unit's actions against them.
module lg_update_chk (
    input logic                       clk,
    input logic                       rst_n,
    // Slot allocation as seen on sd_start, with the key taken from the entry
    input logic                       alloc,
    input logic [  `LG_USLOT_W-1:0]   alloc_slot,
    input logic [    `LG_KEY_W-1:0]   alloc_key,
    input logic                       sd_start_valid,
    input logic [  `LG_USLOT_W-1:0]   sd_start_slot,
    input logic                       haz_take_valid,
    input logic [  `LG_USLOT_W-1:0]   haz_take_slot,
    input logic [`LG_NUM_USLOTS-1:0]  haz_write_ok,
    input logic                       haz_release_valid,
    input logic [  `LG_USLOT_W-1:0]   haz_release_slot,
    input logic                       ul_valid,
    input logic                       ul_ready,
    input logic [  `LG_USLOT_W-1:0]   ul_slot,
    input logic [    `LG_JOB_W-1:0]   ul_job,
    input logic [  `LG_TABLE_W-1:0]   ul_table,
    input logic                       ul_gen_slot,
    input logic [    `LG_ROW_W-1:0]   ul_row,
    input logic [  `LG_BEATS_W-1:0]   ul_beats,
    input logic                       su_req_valid,
    input logic                       su_req_ready,
    input logic [   `LG_ADDR_W-1:0]   su_req_addr,
    input logic [  `LG_BEATS_W-1:0]   su_req_beats,
    input logic [ `LG_SR_TAG_W-1:0]   su_req_tag,
    input logic                       uinv_valid,
    input logic                       uinv_ready,
    input logic [  `LG_TABLE_W-1:0]   uinv_table,
    input logic                       uinv_slot,
    input logic [    `LG_ROW_W-1:0]   uinv_row,
    input logic                       ue_valid,
    input logic                       ue_ready,
    input logic [    `LG_JOB_W-1:0]   ue_job,
    input logic [    `LG_POS_W-1:0]   ue_pos,
    input logic [     `LG_EC_W-1:0]   ue_cause,
    input logic                       uw_valid,
    input logic                       uw_ready,
    input logic [   `LG_ADDR_W-1:0]   uw_addr,
    input logic [  `LG_BEATS_W-1:0]   uw_beats,
    input logic                       uw_last,
    input logic                       sd_write_valid,
    input logic                       sd_write_ready,
    input logic [  `LG_USLOT_W-1:0]   sd_write_slot,
    input logic                       dw_valid,
    input logic                       dw_ready,
    input logic                       dw_last,
    input logic                       sd_cancel_valid,
    input logic [  `LG_USLOT_W-1:0]   sd_cancel_slot,
    input logic                       cv_valid,
    input logic                       cv_update,
    input logic                       cv_ready_update,
    input logic [  `LG_USLOT_W-1:0]   cv_uslot,
    input logic                       cv_last,
    input logic                       cv_end,
    input logic                       sent_valid,
    input logic [  `LG_USLOT_W-1:0]   sent_slot,
    input logic                       sent_final,
    input logic                       bdone_valid,
    input logic [  `LG_USLOT_W-1:0]   bdone_slot,
    input logic                       ujob_done_valid,
    input logic [`LG_UPD_COUNT_W-1:0] ujob_done_count,
    input logic [`LG_UPD_COUNT_W-1:0] ujob_done_errors
);

  localparam int NS = `LG_NUM_USLOTS;

  // Checker state per slot
  logic [NS-1:0] busy;
  logic [NS-1:0] live;
  logic [NS-1:0] taken;
  logic [NS-1:0] held;
  logic [NS-1:0] cancelled;
  logic [NS-1:0] delivered;
  logic [NS-1:0] looked;
  logic [NS-1:0] written;
  logic [NS-1:0] final_sent;
  logic [NS-1:0] inv_done;
  logic [31:0] age[NS];
  logic [`LG_KEY_W-1:0] key[NS];
  logic [3:0] sent_count[NS];
  logic [3:0] done_count[NS];
  logic [31:0] next_age;
  logic write_open;

  wire ul_take = ul_valid && ul_ready;
  wire wr_take = sd_write_valid && sd_write_ready;
  wire cv_take = cv_valid && cv_update && cv_ready_update;
  wire inv_take = uinv_valid && uinv_ready;
  wire [`LG_KEY_W-1:0] ul_key = {ul_table, ul_gen_slot, ul_row};
  wire [`LG_KEY_W-1:0] inv_key = {uinv_table, uinv_slot, uinv_row};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= '0;
      live       <= '0;
      taken      <= '0;
      held       <= '0;
      cancelled  <= '0;
      delivered  <= '0;
      looked     <= '0;
      written    <= '0;
      final_sent <= '0;
      inv_done   <= '0;
      next_age   <= '0;
      write_open <= 1'b0;
    end else begin
      if (alloc) begin
        busy[alloc_slot]       <= 1'b1;
        live[alloc_slot]       <= 1'b1;
        taken[alloc_slot]      <= 1'b0;
        held[alloc_slot]       <= 1'b0;
        cancelled[alloc_slot]  <= 1'b0;
        delivered[alloc_slot]  <= 1'b0;
        looked[alloc_slot]     <= 1'b0;
        written[alloc_slot]    <= 1'b0;
        final_sent[alloc_slot] <= 1'b0;
        inv_done[alloc_slot]   <= 1'b0;
        age[alloc_slot]        <= next_age;
        key[alloc_slot]        <= alloc_key;
        sent_count[alloc_slot] <= '0;
        done_count[alloc_slot] <= '0;
        next_age               <= next_age + 1;
      end
      if (haz_take_valid) begin
        taken[haz_take_slot] <= 1'b1;
        held[haz_take_slot]  <= 1'b1;
      end
      if (haz_release_valid) begin
        live[haz_release_slot] <= 1'b0;
        held[haz_release_slot] <= 1'b0;
      end
      if (sd_cancel_valid) begin
        live[sd_cancel_slot]      <= 1'b0;
        cancelled[sd_cancel_slot] <= 1'b1;
      end
      if (cv_take && (cv_last || cv_end)) delivered[cv_uslot] <= 1'b1;
      if (ul_take) looked[ul_slot] <= 1'b1;
      if (wr_take) written[sd_write_slot] <= 1'b1;
      if (sent_valid) begin
        sent_count[sent_slot] <= sent_count[sent_slot] + 1'b1;
        if (sent_final) final_sent[sent_slot] <= 1'b1;
      end
      if (bdone_valid) done_count[bdone_slot] <= done_count[bdone_slot] + 1'b1;
      if (inv_take) begin
        for (int s = 0; s < NS; s++) begin
          if (busy[s] && final_sent[s] && (key[s] == inv_key)) inv_done[s] <= 1'b1;
        end
      end
      if (wr_take) write_open <= 1'b1;
      else if (dw_valid && dw_ready && dw_last) write_open <= 1'b0;
    end
  end

  // A lookup goes out only when no older live slot holds the same key
  function automatic logic older_same_key(input logic [`LG_USLOT_W-1:0] s);
    older_same_key = 1'b0;
    for (int j = 0; j < NS; j++) begin
      if ((j != int'(s)) && live[j] && (key[j] == key[s]) && (age[j] < age[s])) older_same_key = 1'b1;
    end
  endfunction

  ap_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n) ul_take |-> !older_same_key(ul_slot))
  else $error("lg_update: slot %0d looked up a row that an older live slot holds", ul_slot);

  // The data half starts a slot only in the cycle after its allocation
  ap_start_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    sd_start_valid |-> $past(alloc) && $past(rst_n) && (sd_start_slot == $past(alloc_slot)))
  else $error("lg_update: start of slot %0d without an allocation", sd_start_slot);

  ap_alloc_then_start :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> sd_start_valid)
  else $error("lg_update: slot %0d allocated without a start", $past(alloc_slot));

  ap_lookup_key :
  assert property (@(posedge clk) disable iff (!rst_n) ul_take |-> busy[ul_slot] && (ul_key == key[ul_slot]))
  else $error("lg_update: lookup of slot %0d names another row", ul_slot);

  // Writes wait for the watermark, the take and the row
  ap_write_after_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_take |-> haz_write_ok[sd_write_slot] && taken[sd_write_slot] && delivered[sd_write_slot]
                && !cancelled[sd_write_slot])
  else $error("lg_update: slot %0d wrote before its hazard, watermark or row", sd_write_slot);

  // Rows find their slot by number alone, so a slot whose row is still to
  // come is never allocated again, cancelled or not
  ap_slot_reuse_after_row :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !looked[alloc_slot] || delivered[alloc_slot])
  else $error("lg_update: slot %0d allocated again before its row was delivered", alloc_slot);

  ap_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> !write_open)
  else $error("lg_update: a write started while another streams");

  // Release after both write responses and the cache invalidation
  ap_release_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (haz_release_valid && !cancelled[haz_release_slot]) |->
      final_sent[haz_release_slot] && (sent_count[haz_release_slot] == done_count[haz_release_slot])
      && inv_done[haz_release_slot])
  else $error("lg_update: slot %0d released before its writes or invalidation", haz_release_slot);

  // A cancelled slot leaves the row order at once but holds its hazard until
  // it releases it, so the release is checked against the hazard alone
  ap_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) haz_release_valid |-> held[haz_release_slot])
  else $error("lg_update: release of slot %0d without a hazard", haz_release_slot);

  ap_cancel_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    sd_cancel_valid |-> busy[sd_cancel_slot] && !written[sd_cancel_slot] && !cancelled[sd_cancel_slot])
  else $error("lg_update: slot %0d cancelled after its write started", sd_cancel_slot);

  // Stream reads: 1 to 8 beats, aligned, inside one 4 KB page
  ap_su_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_req_valid |-> (su_req_beats >= 1) && (su_req_beats <= 8) && (su_req_addr[5:0] == 6'd0)
                     && ({1'b0, su_req_addr[11:6]} + su_req_beats <= 7'd64))
  else $error("lg_update: malformed stream read");

  // Bursts stay inside one page
  ap_uw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    uw_valid |-> (uw_beats >= 1) && ({1'b0, uw_addr[11:6]} + uw_beats <= 7'd64))
  else $error("lg_update: update burst crosses a 4 KB boundary");

  // Held payloads
  ap_su_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_req_valid && !su_req_ready |=> su_req_valid && $stable(su_req_addr) && $stable(su_req_beats)
                                      && $stable(su_req_tag))
  else $error("lg_update: stream read changed while waiting");

  ap_ul_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ul_valid && !ul_ready |=> ul_valid && $stable(ul_slot) && $stable(ul_job) && $stable(ul_key)
                              && $stable(ul_beats))
  else $error("lg_update: lookup changed while waiting");

  ap_uinv_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uinv_valid && !uinv_ready |=> uinv_valid && $stable(inv_key))
  else $error("lg_update: invalidation changed while waiting");

  ap_ue_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ue_valid && !ue_ready |=> ue_valid && $stable(ue_job) && $stable(ue_pos) && $stable(ue_cause))
  else $error("lg_update: error record changed while waiting");

  ap_counts :
  assert property (@(posedge clk) disable iff (!rst_n) ujob_done_valid |-> ujob_done_errors <= ujob_done_count)
  else $error("lg_update: more error records than indices ended");

  // Cover points
  cp_repeated_row_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ul_take && (next_age > age[ul_slot] + 1));
  cp_split_burst :
  cover property (@(posedge clk) disable iff (!rst_n) uw_valid && uw_ready && uw_last && (uw_addr[11:6] != 6'd0)
                                                   && ({1'b0, uw_addr[11:6]} + uw_beats == 7'd64));
  cp_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) sd_cancel_valid);

endmodule
