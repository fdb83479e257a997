`include "lg_defines.vh"

// Abort progress of lg_fetch_port at a small size. Row bursts belong to
// entry 0 or entry 1, and entry 0 is aborted once at a free time, after which
// it stays an orphan. Under the fairness assumptions below, ABORT_BOUND cycles
// after the abort, or after the last burst of entry 0 that lg_fetch hands
// over after it, no burst of entry 0 is queued and no read node holds one.
module lg_fetch_port_abort_formal #(
    parameter NODES          = 2,
    parameter NODE_W         = 1,
    parameter IDS            = 2,
    parameter ID_W           = 1,
    parameter ID_COUNT_W     = 2,
    parameter ROW_NODE_LIMIT = 1,
    parameter ROW_BEAT_LIMIT = 4,
    parameter ROW_BEAT_W     = 8,
    parameter STREAM_LIMIT   = 8,
    parameter BURST_DEPTH    = 2,
    parameter BURST_ADDR_W   = 1,
    parameter SFIFO_DEPTH    = 2,
    parameter SFIFO_ADDR_W   = 1,
    parameter MEM_STALL      = 1,
    parameter SINK_STALL     = 0,
    parameter STREAMS_AFTER  = 2,
    parameter ABORT_BOUND    = 16
) (
    input wire            clk,
    input wire            rst_n,
    input wire            abort,
    input wire            burst_valid,
    input wire            burst_orphan_entry,
    input wire            burst_long,
    input wire            drop_ready,
    input wire [     2:0] stream_valid,
    input wire            m_axi_arready,
    input wire            m_axi_rvalid,
    input wire [ID_W-1:0] m_axi_rid,
    input wire            m_axi_rlast,
    input wire            land_hold,
    input wire            sbeat_ready
);

  // Narrowed inputs. Row bursts have 1 or 2 beats and stream reads 1, and
  // addresses, landing fields, tags and data are constant because no control
  // decision of the port reads them. No stream read is of a queue in abort and
  // nothing is kept for one, and the stream budget never binds at two nodes.
  wire [    `LG_ENTRY_W-1:0] burst_entry = {{(`LG_ENTRY_W - 1) {1'b0}}, !burst_orphan_entry};
  wire [    `LG_BEATS_W-1:0] burst_beats = burst_long ? 7'd2 : 7'd1;
  wire [    `LG_BEATS_W-1:0] stream_beats = 7'd1;

  wire                       burst_ready;
  wire [                2:0] stream_ready;
  wire                       m_axi_arvalid;
  wire [           ID_W-1:0] m_axi_arid;
  wire [     `LG_ADDR_W-1:0] m_axi_araddr;
  wire [                7:0] m_axi_arlen;
  wire [                2:0] m_axi_arsize;
  wire [                1:0] m_axi_arburst;
  wire [                3:0] m_axi_arcache;
  wire [                2:0] m_axi_arprot;
  wire                       m_axi_rready;
  wire                       land_valid;
  wire [    `LG_ENTRY_W-1:0] land_entry;
  wire [`LG_LAND_ADDR_W-1:0] land_addr;
  wire [     `LG_DATA_W-1:0] land_data;
  wire [                1:0] land_resp;
  wire [    `LG_BEATS_W-1:0] land_beats;
  wire                       sbeat_valid;
  wire [`LG_SR_CLIENT_W-1:0] sbeat_client;
  wire [   `LG_SR_TAG_W-1:0] sbeat_tag;
  wire [     `LG_DATA_W-1:0] sbeat_data;
  wire [                1:0] sbeat_resp;
  wire                       sbeat_last;
  wire                       drop_valid;
  wire [    `LG_ENTRY_W-1:0] drop_entry;
  wire [    `LG_BEATS_W-1:0] drop_beats;
  wire [    `LG_BEATS_W-1:0] drop_total;

  reg                        aborted;
  wire [`LG_NUM_ENTRIES-1:0] entry_orphan = {{(`LG_NUM_ENTRIES - 1) {1'b0}}, aborted};

  lg_fetch_port #(
      .NUM_NODES     (NODES),
      .NODE_W        (NODE_W),
      .NUM_IDS       (IDS),
      .ID_W          (ID_W),
      .ID_COUNT_W    (ID_COUNT_W),
      .ROW_NODE_LIMIT(ROW_NODE_LIMIT),
      .ROW_BEAT_LIMIT(ROW_BEAT_LIMIT),
      .ROW_BEAT_W    (ROW_BEAT_W),
      .STREAM_LIMIT  (STREAM_LIMIT),
      .ABORT_NODES   (0),
      .ABORT_BEATS   (0),
      .BURST_DEPTH   (BURST_DEPTH),
      .BURST_ADDR_W  (BURST_ADDR_W),
      .SFIFO_DEPTH   (SFIFO_DEPTH),
      .SFIFO_ADDR_W  (SFIFO_ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (burst_valid),
      .burst_ready  (burst_ready),
      .burst_addr   ({(`LG_ADDR_W - 6) {1'b0}}),
      .burst_beats  (burst_beats),
      .burst_entry  (burst_entry),
      .burst_land   ({`LG_LAND_ADDR_W{1'b0}}),
      .burst_total  (burst_beats),
      .entry_orphan (entry_orphan),
      .drop_valid   (drop_valid),
      .drop_ready   (drop_ready),
      .drop_entry   (drop_entry),
      .drop_beats   (drop_beats),
      .drop_total   (drop_total),
      .stream_valid (stream_valid),
      .stream_abort (3'b000),
      .stream_ready (stream_ready),
      .stream_addr  ({(3 * (`LG_ADDR_W - 6)) {1'b0}}),
      .stream_beats ({3{stream_beats}}),
      .stream_tag   ({(3 * `LG_SR_TAG_W) {1'b0}}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ({`LG_DATA_W{1'b0}}),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (m_axi_rlast),
      .land_hold    (land_hold),
      .land_valid   (land_valid),
      .land_entry   (land_entry),
      .land_addr    (land_addr),
      .land_data    (land_data),
      .land_resp    (land_resp),
      .land_beats   (land_beats),
      .sbeat_valid  (sbeat_valid),
      .sbeat_ready  (sbeat_ready),
      .sbeat_client (sbeat_client),
      .sbeat_tag    (sbeat_tag),
      .sbeat_data   (sbeat_data),
      .sbeat_resp   (sbeat_resp),
      .sbeat_last   (sbeat_last)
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

  // Abort of entry 0, once
  wire abort_now = rst_n && abort && !aborted;

  always @(posedge clk) begin
    if (!rst_n) aborted <= 1'b0;
    else if (abort_now) aborted <= 1'b1;
  end

  // Memory model. Each ID keeps the lengths of its bursts whose AR was taken,
  // oldest in bit 0, and the beat reached in its oldest burst.
  wire ar_fire = rst_n && m_axi_arvalid && m_axi_arready;
  wire r_take = rst_n && m_axi_rvalid && m_axi_rready;
  wire r_pop = r_take && m_axi_rlast;

  reg [ID_COUNT_W-1:0] mem_count[0:IDS-1];
  reg [NODES-1:0] mem_long[0:IDS-1];
  reg [IDS-1:0] mem_beat;
  reg [NODES-1:0] long_after_pop;
  reg [ID_COUNT_W-1:0] count_after_pop;
  integer k;

  always @(posedge clk) begin
    for (k = 0; k < IDS; k = k + 1) begin
      count_after_pop = mem_count[k] - (r_pop && m_axi_rid == k);
      long_after_pop  = (r_pop && m_axi_rid == k) ? mem_long[k] >> 1 : mem_long[k];
      if (ar_fire && m_axi_arid == k) long_after_pop[count_after_pop] = m_axi_arlen[0];
      if (!rst_n) begin
        mem_count[k] <= {ID_COUNT_W{1'b0}};
        mem_beat[k]  <= 1'b0;
      end else begin
        mem_count[k] <= count_after_pop + (ar_fire && m_axi_arid == k);
        mem_long[k]  <= long_after_pop;
        if (r_take && m_axi_rid == k) mem_beat[k] <= !m_axi_rlast;
      end
    end
  end

  reg outstanding;

  always @(*) begin
    outstanding = 1'b0;
    for (k = 0; k < IDS; k = k + 1) begin
      if (mem_count[k] != 0) outstanding = 1'b1;
    end
  end

  // The memory answers only bursts whose AR it has taken, in order per ID,
  // with exactly ARLEN + 1 beats
  always @(*) begin
    if (reset_seen && m_axi_rvalid) begin
      assume (mem_count[m_axi_rid] != 0);
      assume (m_axi_rlast == (mem_beat[m_axi_rid] == mem_long[m_axi_rid][0]));
    end
  end

  // Fairness. The memory leaves an AR waiting for at most MEM_STALL cycles in
  // a row. While a burst is outstanding it leaves the R channel idle with
  // RREADY high in at most MEM_STALL cycles between two beats, and an ID that
  // was passed over for a beat of another ID is served next. The landing
  // port, the stream sink and the drop port stall for at most SINK_STALL
  // cycles in a row. At most STREAMS_AFTER stream reads start after the
  // abort, because stream reads go ahead of row bursts and could hold a
  // queued burst back for ever.
  reg [3:0] ar_stall;
  reg [3:0] r_stall;
  reg [3:0] hold_stall;
  reg [3:0] sbeat_stall;
  reg [3:0] drop_stall;
  reg [3:0] streams_after;
  reg [IDS-1:0] passed_over;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_stall      <= 4'd0;
      r_stall       <= 4'd0;
      hold_stall    <= 4'd0;
      sbeat_stall   <= 4'd0;
      drop_stall    <= 4'd0;
      streams_after <= 4'd0;
      passed_over   <= {IDS{1'b0}};
    end else begin
      ar_stall    <= (m_axi_arvalid && !m_axi_arready) ? ar_stall + 4'd1 : 4'd0;
      if (!outstanding || r_take) r_stall <= 4'd0;
      else if (m_axi_rready && !m_axi_rvalid) r_stall <= r_stall + 4'd1;
      hold_stall  <= land_hold ? hold_stall + 4'd1 : 4'd0;
      sbeat_stall <= (sbeat_valid && !sbeat_ready) ? sbeat_stall + 4'd1 : 4'd0;
      drop_stall  <= (drop_valid && !drop_ready) ? drop_stall + 4'd1 : 4'd0;
      if (aborted && stream_ready != 3'b000) streams_after <= streams_after + 4'd1;
      for (k = 0; k < IDS; k = k + 1) begin
        if (r_take && m_axi_rid == k) passed_over[k] <= 1'b0;
        else if (r_take && mem_count[k] != 0) passed_over[k] <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (reset_seen) begin
      if (ar_stall == MEM_STALL) assume (m_axi_arready);
      if (r_stall == MEM_STALL && outstanding && m_axi_rready) assume (m_axi_rvalid);
      for (k = 0; k < IDS; k = k + 1) begin
        if (passed_over[k] && mem_count[k] != 0 && m_axi_rvalid) assume (m_axi_rid == k);
      end
      if (hold_stall == SINK_STALL) assume (!land_hold);
      if (sbeat_stall == SINK_STALL) assume (sbeat_ready);
      if (drop_stall == SINK_STALL) assume (drop_ready);
      if (streams_after == STREAMS_AFTER) assume (stream_valid == 3'b000);
    end
  end

  // Bursts of entry 0 in the burst queue and in read nodes
  wire push = rst_n && burst_valid && burst_ready;
  wire pop = rst_n && u_dut.bq_valid && u_dut.bq_ready;
  wire bq_orphan_entry = u_dut.bq_entry == {`LG_ENTRY_W{1'b0}};
  reg [BURST_ADDR_W:0] queued;
  reg [NODES-1:0] node_orphan;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued      <= {(BURST_ADDR_W + 1) {1'b0}};
      node_orphan <= {NODES{1'b0}};
    end else begin
      queued <= queued + (push && burst_orphan_entry) - (pop && bq_orphan_entry);
      for (k = 0; k < NODES; k = k + 1) begin
        if (u_dut.ar_load && u_dut.free_node == k) node_orphan[k] <= u_dut.take_row && bq_orphan_entry;
      end
    end
  end

  reg in_flight;

  always @(*) begin
    in_flight = 1'b0;
    for (k = 0; k < NODES; k = k + 1) begin
      if (node_orphan[k] && !u_dut.node_free_reg[k]) in_flight = 1'b1;
    end
  end

  wire orphan_held = queued != 0 || in_flight;

  // Cycles since the abort or since the last burst of entry 0 handed over
  // after it
  reg [7:0] since;

  always @(posedge clk) begin
    if (!rst_n || !aborted || (push && burst_orphan_entry)) since <= 8'd0;
    else if (since != 8'hff) since <= since + 8'd1;
  end

  // Progress
  always @(*) begin
    if (reset_seen && aborted && since >= ABORT_BOUND) assert (!orphan_held);
  end

  // Reachability
  always @(*) begin
    if (reset_seen) begin
      cover (abort_now && queued != 0 && in_flight && mem_count[0] != 0 && mem_count[1] != 0);
      cover (aborted && drop_valid && drop_ready && in_flight && r_take);
    end
  end

endmodule
