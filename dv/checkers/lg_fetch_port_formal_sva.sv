`include "lg_defines.vh"

// Concurrent forms of the lg_fetch_port proof properties. A shadow keeps
// every burst in AXI order per ID, so every burst is followed, not just one.
module lg_fetch_port_formal_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ar_load,
    input logic [                7:0] free_node,
    input logic [    `LG_RD_ID_W-1:0] load_id,
    input logic [               26:0] load_info,
    input logic [              255:0] node_free,
    input logic [                7:0] r_node,
    input logic                       r1_valid,
    input logic [               26:0] r1_info,
    input logic                       sfifo_ready,
    input logic [                7:0] row_nodes,
    input logic [                8:0] row_beats,
    input logic [                7:0] stream_beats,
    input logic [                8:0] nodes_used,
    input logic                       take_stream,
    input logic                       take_row,
    input logic [                6:0] load_beats,
    input logic [                2:0] abort_request,
    input logic [                2:0] stream_grant,
    input logic [                2:0] stream_fits,
    input logic                       ar_load_ok,
    input logic                       arvalid,
    input logic                       arready,
    input logic [    `LG_RD_ID_W-1:0] arid,
    input logic [     `LG_ADDR_W-1:0] araddr,
    input logic [                7:0] arlen,
    input logic                       rvalid,
    input logic                       rready,
    input logic [    `LG_RD_ID_W-1:0] rid,
    input logic                       rlast,
    input logic                       land_valid,
    input logic [    `LG_ENTRY_W-1:0] land_entry,
    input logic [`LG_LAND_ADDR_W-1:0] land_addr,
    input logic [    `LG_BEATS_W-1:0] land_beats
);

  localparam int InfoW = 27;
  localparam int RowNodeLimit = 208;
  localparam int RowBeatLimit = 256;
  localparam int StreamLimit = 128;
  localparam int AbortNodes = 16;
  localparam int AbortBeats = 48;

  typedef struct packed {
    logic [7:0] node;
    logic [InfoW-1:0] info;
  } burst_t;

  burst_t in_flight[64][$];
  logic [255:0] busy;
  logic live_seen;
  logic wrong_node;
  logic [5:0] beat[64];

  // Expected landing beat, two cycles after its R handshake
  logic expect1_valid;
  logic expect2_valid;
  logic [InfoW-2:0] expect1_info;
  logic [InfoW-2:0] expect2_info;
  logic [5:0] expect1_beat;
  logic [5:0] expect2_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 64; id++) begin
        in_flight[id].delete();
        beat[id] <= '0;
      end
      busy <= '0;
      live_seen <= 1'b0;
      wrong_node <= 1'b0;
      expect1_valid <= 1'b0;
      expect2_valid <= 1'b0;
    end else begin
      live_seen <= 1'b1;
      wrong_node <= 1'b0;
      expect1_valid <= 1'b0;
      if (rvalid && rready) begin
        if (in_flight[rid].size() == 0 || in_flight[rid][0].node != r_node) wrong_node <= 1'b1;
        else begin
          expect1_valid <= !in_flight[rid][0].info[InfoW-1];
          expect1_info  <= in_flight[rid][0].info[InfoW-2:0];
          expect1_beat  <= beat[rid];
          if (rlast) begin
            busy[r_node] <= 1'b0;
            void'(in_flight[rid].pop_front());
          end
        end
        beat[rid] <= rlast ? 6'd0 : beat[rid] + 6'd1;
      end
      if (ar_load) begin
        busy[free_node] <= 1'b1;
        in_flight[load_id].push_back('{node: free_node, info: load_info});
      end
      expect2_valid <= expect1_valid;
      expect2_info  <= expect1_info;
      expect2_beat  <= expect1_beat;
    end
  end

  a_fetch_node_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> !busy[free_node] && node_free[free_node]);

  a_fetch_pool :
  assert property (@(posedge clk) disable iff (!rst_n) node_free == ~busy);

  a_fetch_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_node);

  a_fetch_row_nodes :
  assert property (@(posedge clk) disable iff (!rst_n) int'(row_nodes) <= RowNodeLimit);

  a_fetch_row_beats :
  assert property (@(posedge clk) disable iff (!rst_n) int'(row_beats) <= RowBeatLimit);

  a_fetch_stream_beats :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stream_beats) <= StreamLimit);

  a_fetch_nodes_used :
  assert property (@(posedge clk) disable iff (!rst_n) int'(nodes_used) == $countones(busy));

  // Reads of queues not in abort leave the abort reserve alone
  a_fetch_open_nodes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && !(take_stream && abort_request != 3'b000) |-> int'(nodes_used) < 256 - AbortNodes);

  a_fetch_open_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_stream && abort_request == 3'b000
      |-> int'(stream_beats) + int'(load_beats) <= StreamLimit - AbortBeats);

  // A read of a queue in abort goes first, and waits only for a node or room
  a_fetch_abort_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_stream && abort_request != 3'b000 |-> (stream_grant & abort_request) != 3'b000);

  a_fetch_abort_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_request != 3'b000 && ar_load_ok && node_free != '0 && (stream_grant & stream_fits) != 3'b000
      |-> take_stream && !take_row);

  a_fetch_stream_room :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid && r1_info[InfoW-1] |-> sfifo_ready);

  a_fetch_rready_live :
  assert property (@(posedge clk) disable iff (!rst_n) rready |-> live_seen);

  a_fetch_arlen :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd63);

  a_fetch_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_fetch_land :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect2_valid |-> land_valid && land_entry == expect2_info[InfoW-2-:`LG_ENTRY_W]
                        && land_addr == expect2_info[`LG_BEATS_W+`LG_LAND_ADDR_W-1-:`LG_LAND_ADDR_W]
                                        + `LG_LAND_ADDR_W'(expect2_beat)
                        && land_beats == expect2_info[`LG_BEATS_W-1:0]);

  a_fetch_land_only :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> expect2_valid);

endmodule

bind lg_fetch_port lg_fetch_port_formal_sva u_fetch_port_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_load      (ar_load),
    .free_node    (free_node),
    .load_id      (load_id),
    .load_info    (load_info),
    .node_free    (node_free_reg),
    .r_node       (r_node),
    .r1_valid     (r1_valid_reg),
    .r1_info      (r1_info),
    .sfifo_ready  (sfifo_ready),
    .row_nodes    (row_nodes_reg),
    .row_beats    (row_beats_reg),
    .stream_beats (stream_beats_reg),
    .nodes_used   (nodes_used_reg),
    .take_stream  (take_stream),
    .take_row     (take_row),
    .load_beats   (load_beats),
    .abort_request(abort_request),
    .stream_grant (stream_grant),
    .stream_fits  (stream_fits),
    .ar_load_ok   (ar_load_ok),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .arid         (m_axi_arid),
    .araddr       (m_axi_araddr),
    .arlen        (m_axi_arlen),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rid          (m_axi_rid),
    .rlast        (m_axi_rlast),
    .land_valid   (land_valid),
    .land_entry   (land_entry),
    .land_addr    (land_addr),
    .land_beats   (land_beats)
);
