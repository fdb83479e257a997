`include "lg_defines.vh"

// Bag items that lg_reduce counts belong to the bag framed on their lane
module lg_lane_bag_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frm_valid,
    input logic [`LG_LANE_W-1:0] frm_lane,
    input logic                  dl_valid,
    input logic                  dl_ready,
    input logic [`LG_LANE_W-1:0] dl_lane,
    input logic                  dl_update,
    input logic                  cv_valid,
    input logic                  cv_ready,
    input logic [`LG_LANE_W-1:0] cv_lane,
    input logic                  cv_update,
    input logic                  cv_end,
    input logic                  reduce_drop
);

  // An item carries the number of frames its lane had seen when it left
  // lg_assemble. lg_convert keeps order, so the items form one queue.
  typedef struct packed {
    logic [`LG_LANE_W-1:0] lane;
    logic [31:0]           framing;
  } item_t;

  logic [31:0] framing[`LG_NUM_LANES];
  item_t       items[$];

  logic        stale_reg;
  logic        order_reg;
  logic        lost_reg;
  item_t       bad_item_reg;
  logic [31:0] bad_framing_reg;
  logic        bad_end_reg;

  wire item_in = dl_valid && dl_ready && !dl_update;
  wire item_out = cv_valid && cv_ready && !cv_update;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < `LG_NUM_LANES; l++) framing[l] = 0;
      items.delete();
      stale_reg <= 1'b0;
      order_reg <= 1'b0;
      lost_reg  <= 1'b0;
    end else begin
      // Taken by lg_reduce
      stale_reg <= 1'b0;
      order_reg <= 1'b0;
      lost_reg  <= 1'b0;
      if (item_out) begin
        if (items.size() == 0) begin
          lost_reg <= 1'b1;
        end else begin
          item_t head;
          head = items.pop_front();
          bad_item_reg    <= head;
          bad_framing_reg <= framing[cv_lane];
          bad_end_reg     <= cv_end;
          if (head.lane != cv_lane) begin
            order_reg <= 1'b1;
          end else if (!reduce_drop && head.framing != framing[cv_lane]) begin
            stale_reg <= 1'b1;
          end
        end
      end

      // Left lg_assemble, before the frame of the same cycle
      if (item_in) items.push_back('{lane: dl_lane, framing: framing[dl_lane]});

      if (frm_valid) framing[frm_lane] = framing[frm_lane] + 1;
    end
  end

  a_item_of_lane_bag :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_reg)
  else
    $error(
        "lane_bag: %s of lane %0d from frame %0d counted for frame %0d",
        bad_end_reg ? "end marker" : "chunk",
        bad_item_reg.lane,
        bad_item_reg.framing,
        bad_framing_reg
    );

  a_items_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_reg)
  else $error("lane_bag: item of lane %0d left lg_convert out of order", bad_item_reg.lane);

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n) !lost_reg)
  else $error("lane_bag: lg_convert gave an item that never entered it");

endmodule
