`include "lg_defines.vh"

// Contract rules of lg_update_data as seen at its ports
module lg_update_data_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sd_start_valid,
    input logic [  `LG_USLOT_W-1:0]   sd_start_slot,
    input logic [                5:0] sd_start_row_offset,
    input logic                       sd_cancel_valid,
    input logic [  `LG_USLOT_W-1:0]   sd_cancel_slot,
    input logic                       ds_step_valid,
    input logic [  `LG_USLOT_W-1:0]   ds_step_slot,
    input logic                       ds_done_valid,
    input logic [  `LG_USLOT_W-1:0]   ds_done_slot,
    input logic                       cv_valid,
    input logic                       cv_update,
    input logic                       cv_end,
    input logic                       cv_ready_update,
    input logic                       sd_write_valid,
    input logic                       sd_write_ready,
    input logic [  `LG_USLOT_W-1:0]   sd_write_slot,
    input logic                       dw_valid,
    input logic                       dw_ready,
    input logic [   `LG_DATA_W-1:0]   dw_data,
    input logic [   `LG_STRB_W-1:0]   dw_strb,
    input logic                       dw_last
);

  logic [`LG_NUM_USLOTS-1:0] stepped;
  logic [`LG_NUM_USLOTS-1:0] done;
  logic [`LG_NUM_USLOTS-1:0] live;
  logic writing;
  logic first_beat;
  logic [5:0] write_offset;
  logic [5:0] offsets[`LG_NUM_USLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      stepped <= '0;
      done <= '0;
      live <= '0;
      writing <= 1'b0;
      first_beat <= 1'b0;
    end else begin
      if (ds_step_valid) stepped[ds_step_slot] <= 1'b1;
      if (ds_done_valid) done[ds_done_slot] <= 1'b1;
      if (sd_cancel_valid) live[sd_cancel_slot] <= 1'b0;
      if (sd_start_valid) begin
        stepped[sd_start_slot] <= 1'b0;
        done[sd_start_slot] <= 1'b0;
        live[sd_start_slot] <= 1'b1;
        offsets[sd_start_slot] <= sd_start_row_offset;
      end
      if (sd_write_valid && sd_write_ready) begin
        writing <= 1'b1;
        first_beat <= 1'b1;
        write_offset <= offsets[sd_write_slot];
      end
      if (dw_valid && dw_ready) begin
        first_beat <= 1'b0;
        if (dw_last) writing <= 1'b0;
      end
    end
  end

  a_step_once :
  assert property (@(posedge clk) disable iff (!rst_n) ds_step_valid |-> !stepped[ds_step_slot])
  else $error("lg_update_data %m: second step for slot %0d", ds_step_slot);

  a_step_live :
  assert property (@(posedge clk) disable iff (!rst_n) ds_step_valid |-> live[ds_step_slot])
  else $error("lg_update_data %m: step for slot %0d that is not live", ds_step_slot);

  a_done_after_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_done_valid |-> stepped[ds_done_slot] && !done[ds_done_slot] && live[ds_done_slot])
  else $error("lg_update_data %m: row done for slot %0d out of turn", ds_done_slot);

  a_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cv_valid && cv_update && cv_end |-> cv_ready_update)
  else $error("lg_update_data %m: cv_end transfer not taken at once");

  a_write_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) writing |-> !sd_write_ready)
  else $error("lg_update_data %m: write ready while a row streams");

  a_beat_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |-> writing)
  else $error("lg_update_data %m: beat outside a write");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && !dw_ready |=> dw_valid && $stable(dw_data) && $stable(dw_strb) && $stable(dw_last))
  else $error("lg_update_data %m: beat changed while stalled");

  a_strobe_row :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |-> dw_strb != '0)
  else $error("lg_update_data %m: beat without row bytes");

  // Only the last beat may end early and only the first may start late
  a_strobe_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && !dw_last && !first_beat |-> dw_strb == '1)
  else $error("lg_update_data %m: middle beat with a partial strobe");

  a_strobe_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && first_beat |-> dw_strb[write_offset] &&
      (dw_strb & ((64'd1 << write_offset) - 64'd1)) == '0)
  else $error("lg_update_data %m: first beat does not start at the row offset");

  a_strobe_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && !dw_last |-> dw_strb[`LG_STRB_W-1])
  else $error("lg_update_data %m: beat before the last ends short");

endmodule
