`include "lg_defines.vh"

// Chunk, lane and readout rules of lg_reduce
module lg_reduce_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                frm_valid,
    input logic [              `LG_LANE_W-1:0] frm_lane,
    input logic                                cv_valid,
    input logic                                cv_update,
    input logic [              `LG_LANE_W-1:0] cv_lane,
    input logic [             `LG_GROUP_W-1:0] cv_group,
    input logic [               `LG_LANES-1:0] cv_mask,
    input logic                                cv_first,
    input logic [         `LG_LANE_DATA_W-1:0] cv_data,
    input logic [                        31:0] cv_weight,
    input logic                                cv_end,
    input logic [            `LG_BAGLEN_W-1:0] cv_count,
    input logic [                `LG_EC_W-1:0] cv_cause,
    input logic [                         1:0] cv_resp,
    input logic [               `LG_POS_W-1:0] cv_pos,
    input logic                                cv_ready_reduce,
    input logic [           `LG_NUM_LANES-1:0] lane_done,
    input logic [  `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause,
    input logic [         `LG_NUM_LANES*2-1:0] lane_resp,
    input logic [ `LG_NUM_LANES*`LG_POS_W-1:0] lane_pos,
    input logic                                ro_req_valid,
    input logic                                ro_req_ready,
    input logic [              `LG_LANE_W-1:0] ro_req_lane,
    input logic                                ro_req_discard,
    input logic                                ro_valid,
    input logic                                ro_ready,
    input logic [              `LG_LANE_W-1:0] ro_lane,
    input logic [             `LG_GROUP_W-1:0] ro_group,
    input logic [         `LG_LANE_DATA_W-1:0] ro_data,
    input logic [               `LG_LANES-1:0] ro_mask,
    input logic                                ro_last,
    input logic                                max_write,
    input logic                                sum_valid
);

  localparam int LANES = `LG_NUM_LANES;

  wire cv_mine = cv_valid && !cv_update;
  wire req_take = ro_req_valid && ro_req_ready;
  wire ro_take = ro_valid && ro_ready;

  // Lane occupancy from framing to the end of its readout
  logic [LANES-1:0] open_reg;
  logic reading_reg;
  logic [`LG_LANE_W-1:0] reading_lane_reg;
  logic [`LG_GROUP_W-1:0] next_group_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      reading_reg <= 1'b0;
      reading_lane_reg <= '0;
      next_group_reg <= '0;
    end else begin
      if (req_take) begin
        if (ro_req_discard) begin
          open_reg[ro_req_lane] <= 1'b0;
        end else begin
          reading_reg <= 1'b1;
          reading_lane_reg <= ro_req_lane;
          next_group_reg <= '0;
        end
      end
      if (ro_take) begin
        next_group_reg <= ro_group + 1'b1;
        if (ro_last) begin
          reading_reg <= 1'b0;
          open_reg[ro_lane] <= 1'b0;
        end
      end
      if (frm_valid) begin
        open_reg[frm_lane] <= 1'b1;
      end
    end
  end

  // Chunk handshake
  a_cv_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cv_mine && !cv_ready_reduce |=> cv_valid && !cv_update &&
      $stable({cv_lane, cv_group, cv_mask, cv_first, cv_data, cv_weight, cv_end}) &&
      $stable({cv_count, cv_cause, cv_resp, cv_pos}))
  else $error("lg_reduce: chunk changed or dropped while stalled");

  a_end_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) cv_mine && cv_end |-> cv_ready_reduce)
  else $error("lg_reduce: end marker held back");

  // Framing and finished lanes
  a_frame_free :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid |-> !open_reg[frm_lane])
  else $error("lg_reduce: lane %0d framed before its readout ended", frm_lane);

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_done & ~open_reg) == '0)
  else $error("lg_reduce: lane_done %0h on a lane that is not framed", lane_done);

  a_done_reading :
  assert property (@(posedge clk) disable iff (!rst_n) reading_reg |-> !lane_done[reading_lane_reg])
  else $error("lg_reduce: lane_done on lane %0d during its readout", reading_lane_reg);

  a_req_done :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> lane_done[ro_req_lane])
  else $error("lg_reduce: readout of lane %0d that is not finished", ro_req_lane);

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      a_done_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_done[l] && !(req_take && ro_req_lane == l) |=> lane_done[l])
      else $error("lg_reduce: lane_done %0d dropped before its readout", l);

      a_status_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_done[l] && $past(lane_done[l]) |->
          $stable({lane_cause[l*`LG_EC_W+:`LG_EC_W], lane_resp[l*2+:2],
                   lane_pos[l*`LG_POS_W+:`LG_POS_W]}))
      else $error("lg_reduce: status of finished lane %0d changed", l);
    end
  endgenerate

  // Readout
  a_ro_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ro_valid && !ro_ready |=> ro_valid &&
      $stable({ro_lane, ro_group, ro_data, ro_mask, ro_last}))
  else $error("lg_reduce: readout group changed or dropped while stalled");

  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid |-> !ro_req_ready)
  else $error("lg_reduce: readout request accepted during a readout");

  a_ro_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    ro_valid |-> reading_reg && ro_lane == reading_lane_reg && ro_group == next_group_reg)
  else $error("lg_reduce: group %0d of lane %0d out of order", ro_group, ro_lane);

  a_ro_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    ro_valid |-> ro_mask[0] && ((ro_mask & (ro_mask + 1'b1)) == '0) && (ro_last || &ro_mask))
  else $error("lg_reduce: readout mask %0h", ro_mask);

  logic [`LG_LANE_DATA_W-1:0] ro_mask_bits;

  always_comb begin
    for (int i = 0; i < `LG_LANES; i++) begin
      ro_mask_bits[i*32+:32] = {32{ro_mask[i]}};
    end
  end

  a_ro_masked_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid |-> (ro_data & ~ro_mask_bits) == '0)
  else $error("lg_reduce: readout data outside the mask");

  // One accumulator write per cycle
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(max_write && sum_valid))
  else $error("lg_reduce: max and sum writes in one cycle");

  c_stall : cover property (@(posedge clk) cv_mine && !cv_ready_reduce);
  c_discard : cover property (@(posedge clk) req_take && ro_req_discard);
  c_ro_wait : cover property (@(posedge clk) ro_valid && !ro_ready);

endmodule

bind lg_reduce lg_reduce_chk u_reduce_chk (.*);
