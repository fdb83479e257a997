`include "lg_defines.vh"

// Read-port rules of lg_fetch_port, bound to every port instance
module lg_fetch_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        arvalid,
    input logic        arready,
    input logic [ 5:0] arid,
    input logic [63:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        rvalid,
    input logic        rready,
    input logic [ 5:0] rid,
    input logic        rlast,
    input logic        ar_load,
    input logic        ar_row,
    input logic        land_hold,
    input logic        land_valid,
    input logic [255:0] node_free,
    input logic [ 8:0] id_count  [64],
    input logic [ 7:0] row_nodes,
    input logic [ 8:0] row_beats,
    input logic [ 7:0] stream_beats,
    input logic [ 8:0] nodes_used,
    input logic        drop_valid,
    input logic        drop_ready,
    input logic        drop_orphan,
    input logic [ 6:0] drop_beats,
    input logic [ 6:0] drop_total
);

  localparam int ROW_BEAT_LIMIT = 256;
  localparam int STREAM_BEAT_LIMIT = 128;

  // Shadow of the bursts in flight, per ID in AXI order
  typedef struct {
    int beats;
    bit row;
  } burst_t;

  burst_t in_flight[64][$];
  bit loaded_row;
  int bursts_reg;
  int row_beats_reg;
  int stream_beats_reg;
  bit stray_beat_reg;
  bit wrong_last_reg;

  always @(posedge clk) begin
    int bursts;
    int beats;
    int other_beats;
    bit stray;
    bit wrong_last;

    bursts = bursts_reg;
    beats = row_beats_reg;
    other_beats = stream_beats_reg;
    stray = 1'b0;
    wrong_last = 1'b0;
    if (!rst_n) begin
      for (int id = 0; id < 64; id++) in_flight[id].delete();
      bursts = 0;
      beats = 0;
      other_beats = 0;
    end else begin
      if (arvalid && arready) begin
        in_flight[arid].push_back('{beats: int'(arlen) + 1, row: loaded_row});
        bursts++;
        if (loaded_row) beats += int'(arlen) + 1;
        else other_beats += int'(arlen) + 1;
      end
      if (rvalid && rready) begin
        if (in_flight[rid].size() == 0) begin
          stray = 1'b1;
        end else begin
          in_flight[rid][0].beats--;
          if (in_flight[rid][0].row) beats--;
          else other_beats--;
          if (rlast != (in_flight[rid][0].beats == 0)) wrong_last = 1'b1;
          if (in_flight[rid][0].beats == 0) begin
            void'(in_flight[rid].pop_front());
            bursts--;
          end
        end
      end
    end

    // The AR register holds one burst, so its kind is the one last loaded
    if (ar_load) loaded_row <= ar_row;
    bursts_reg <= bursts;
    row_beats_reg <= beats;
    stream_beats_reg <= other_beats;
    stray_beat_reg <= stray;
    wrong_last_reg <= wrong_last;
  end

  logic ids_idle;

  always_comb begin
    ids_idle = 1'b1;
    for (int id = 0; id < 64; id++) begin
      if (id_count[id] != 9'd0) ids_idle = 1'b0;
    end
  end

  wire port_idle = (bursts_reg == 0) && !arvalid;

  // Reset. There is no reset edge before the first clock, and $past has no
  // defined value there, so the check starts at the second edge.
  bit clocked;
  always @(posedge clk) clocked <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) clocked && $past(!rst_n) |-> !arvalid && !rready)
  else $error("fetch port: ARVALID or RREADY high after a reset edge");

  // Address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
  else $error("fetch port: AR changed or dropped while stalled");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000
                && araddr[5:0] == 6'd0)
  else $error("fetch port: AR attributes or alignment wrong at %0h", araddr);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd63)
  else $error("fetch port: ARLEN %0d over 63", arlen);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> {1'b0, araddr[11:6]} + arlen[6:0] <= 7'd63)
  else $error("fetch port: burst at %0h of %0d beats crosses 4 KB", araddr, arlen + 1);

  // Read data channel, as the memory must drive it
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rlast}))
  else $error("fetch port: R changed while stalled");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_beat_reg)
  else $error("fetch port: R beat for an ID with no burst outstanding");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_last_reg)
  else $error("fetch port: RLAST not on the last beat of a burst");

  // Budgets
  a_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_reg <= 256)
  else $error("fetch port: %0d bursts outstanding", bursts_reg);

  a_row_beats :
  assert property (@(posedge clk) disable iff (!rst_n) row_beats_reg <= ROW_BEAT_LIMIT)
  else $error("fetch port: %0d row beats outstanding", row_beats_reg);

  a_stream_beats :
  assert property (@(posedge clk) disable iff (!rst_n) stream_beats_reg <= STREAM_BEAT_LIMIT)
  else $error("fetch port: %0d stream beats outstanding", stream_beats_reg);

  // Pools come back once nothing is outstanding
  a_pools_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_idle && $past(port_idle) && $past(rst_n)
    |-> node_free == {256{1'b1}} && ids_idle && row_nodes == 8'd0 && row_beats == 9'd0
       && stream_beats == 8'd0 && nodes_used == 9'd0)
  else $error("fetch port: idle with nodes, IDs or row budget still held");

  // Landing hold: at most three beats once hold is up
  a_land_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(land_hold, 1) && $past(land_hold, 2) && $past(land_hold, 3) |-> !land_valid)
  else $error("fetch port: landing beat after three cycles of hold");

  // Orphan drops take no node and cover part of the entry's beats
  a_drop_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> drop_orphan)
  else $error("fetch port: drop of a burst whose entry is not an orphan");

  a_drop_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_ready |-> !ar_row)
  else $error("fetch port: a dropped burst was also issued");

  a_drop_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop_valid |-> drop_beats != 7'd0 && drop_beats <= drop_total)
  else $error("fetch port: drop of %0d beats of %0d", drop_beats, drop_total);

endmodule

bind lg_fetch_port lg_fetch_checker u_fetch_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .arvalid   (m_axi_arvalid),
    .arready   (m_axi_arready),
    .arid      (m_axi_arid),
    .araddr    (m_axi_araddr),
    .arlen     (m_axi_arlen),
    .arsize    (m_axi_arsize),
    .arburst   (m_axi_arburst),
    .arcache   (m_axi_arcache),
    .arprot    (m_axi_arprot),
    .rvalid    (m_axi_rvalid),
    .rready    (m_axi_rready),
    .rid       (m_axi_rid),
    .rlast     (m_axi_rlast),
    .ar_load   (ar_load),
    .ar_row    (take_row),
    .land_hold (land_hold),
    .land_valid(land_valid),
    .node_free (node_free_reg),
    .id_count  (id_count_reg),
    .row_nodes (row_nodes_reg),
    .row_beats (row_beats_reg),
    .stream_beats(stream_beats_reg),
    .nodes_used(nodes_used_reg),
    .drop_valid (drop_valid),
    .drop_ready (drop_ready),
    .drop_orphan(entry_orphan[drop_entry]),
    .drop_beats (drop_beats),
    .drop_total (drop_total)
);

// Orphan drops of lg_fetch, bound to the unit. An orphan request in the
// address stages or the split register leaves them within StageDropBound
// cycles of the first cycle its entry shows as an orphan there, and every
// request's beats are issued or reported on drop_* exactly once. A request
// dropped ahead of A0 on fq_drop_* counts as taken with all its beats left.
module lg_fetch_drop_checker #(
    parameter int StageDropBound = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fq_take,
    input logic [    `LG_ENTRY_W-1:0] fq_entry,
    input logic [    `LG_BEATS_W-1:0] fq_beats,
    input logic                       fq_drop_take,
    input logic [    `LG_ENTRY_W-1:0] fq_drop_entry,
    input logic [    `LG_BEATS_W-1:0] fq_drop_beats,
    input logic [`LG_NUM_ENTRIES-1:0] entry_orphan,
    input logic [                5:0] stage_valid,
    input logic [    `LG_ENTRY_W-1:0] stage_entry [6],
    input logic [                1:0] issue_valid,
    input logic [    `LG_ENTRY_W-1:0] issue_entry [2],
    input logic [    `LG_BEATS_W-1:0] issue_beats [2],
    input logic                       drop_valid,
    input logic [    `LG_ENTRY_W-1:0] drop_entry,
    input logic [    `LG_BEATS_W-1:0] drop_beats,
    input logic [    `LG_BEATS_W-1:0] drop_total
);

  localparam int Entries = `LG_NUM_ENTRIES;

  int waited[Entries];
  int left[Entries];
  int total[Entries];
  logic stage_late;
  logic doubled;
  logic lost;
  logic wrong_total;

  // Cycles each orphan request has spent in the stages as an orphan
  always @(posedge clk) begin
    logic [Entries-1:0] held;
    held = '0;
    for (int s = 0; s < 6; s++) begin
      if (stage_valid[s]) held[stage_entry[s]] = 1'b1;
    end
    for (int e = 0; e < Entries; e++) begin
      if (!rst_n || !held[e] || !entry_orphan[e]) waited[e] <= 0;
      else waited[e] <= waited[e] + 1;
    end
  end

  always_comb begin
    stage_late = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (waited[e] >= StageDropBound) stage_late = 1'b1;
    end
  end

  // Beats of each request not yet issued or dropped
  always @(posedge clk) begin
    int rest[Entries];
    logic double_now;
    logic lost_now;
    logic total_now;

    double_now = 1'b0;
    lost_now = 1'b0;
    total_now = 1'b0;
    for (int e = 0; e < Entries; e++) rest[e] = left[e];
    if (!rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        rest[e]  = 0;
        total[e] <= 0;
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (issue_valid[p]) rest[issue_entry[p]] -= int'(issue_beats[p]);
      end
      if (drop_valid) begin
        rest[drop_entry] -= int'(drop_beats);
        if (int'(drop_total) != total[drop_entry]) total_now = 1'b1;
      end
      for (int e = 0; e < Entries; e++) begin
        if (rest[e] < 0) double_now = 1'b1;
      end
      if (fq_take) begin
        if (rest[fq_entry] != 0) lost_now = 1'b1;
        rest[fq_entry] = int'(fq_beats);
        total[fq_entry] <= int'(fq_beats);
      end
      if (fq_drop_take) begin
        if (rest[fq_drop_entry] != 0) lost_now = 1'b1;
        rest[fq_drop_entry] = int'(fq_drop_beats);
        total[fq_drop_entry] <= int'(fq_drop_beats);
      end
    end
    for (int e = 0; e < Entries; e++) left[e] <= rest[e];
    doubled <= double_now;
    lost <= lost_now;
    wrong_total <= total_now;
  end

  a_stage_drop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !stage_late)
  else $error("fetch: orphan request still in the address stages %0d cycles after its marking", StageDropBound);

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) !doubled)
  else $error("fetch: beats of a request issued or dropped twice");

  a_drop_all :
  assert property (@(posedge clk) disable iff (!rst_n) !lost)
  else $error("fetch: entry requested again with beats neither issued nor dropped");

  a_fq_drop_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) fq_drop_take |-> entry_orphan[fq_drop_entry])
  else $error("fetch: request of a live entry dropped ahead of A0");

  a_drop_total :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_total)
  else $error("fetch: drop with a total other than the request's");

endmodule

bind lg_fetch lg_fetch_drop_checker u_fetch_drop_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fq_take     (fq_valid && fq_ready),
    .fq_entry    (fq_entry),
    .fq_beats    (fq_beats),
    .fq_drop_take (fq_drop_valid && fq_drop_ready),
    .fq_drop_entry(fq_drop_entry),
    .fq_drop_beats(fq_drop_beats),
    .entry_orphan(entry_orphan),
    .stage_valid ({split_valid_reg, a4_valid_reg, a3_valid_reg, a2_valid_reg, a1_valid_reg, a0_valid_reg}),
    .stage_entry ('{a0_entry_reg, a1_entry_reg, a2_entry_reg, a3_entry_reg, a4_entry_reg, split_entry_reg}),
    .issue_valid ({u_port1.take_row, u_port0.take_row}),
    .issue_entry ('{u_port0.bq_entry, u_port1.bq_entry}),
    .issue_beats ('{u_port0.bq_beats, u_port1.bq_beats}),
    .drop_valid  (drop_valid),
    .drop_entry  (drop_entry),
    .drop_beats  (drop_beats),
    .drop_total  (drop_total)
);
