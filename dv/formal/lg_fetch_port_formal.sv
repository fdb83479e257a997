`include "lg_defines.vh"

// Formal harness for lg_fetch_port. A model of the node pool records the owner
// ID, the per-ID sequence number, the length and the entry of every burst, so
// we can check that each R beat goes to the oldest burst of its ID, that no
// node is handed out twice, that the row and stream budgets hold, and that one
// burst, chosen freely, lands where it should. Entries 0 to 3 can be aborted
// once, so that orphan bursts take the drop path, and any stream request may
// be of a queue in abort.
module lg_fetch_port_formal #(
    parameter NODES            = 256,
    parameter NODE_W           = 8,
    parameter IDS              = 64,
    parameter ID_W             = 6,
    parameter SEQ_W            = 9,
    parameter ROW_NODE_LIMIT   = 208,
    parameter ROW_BEAT_LIMIT   = 256,
    parameter ROW_BEAT_W       = 9,
    parameter STREAM_LIMIT     = 128,
    parameter ABORT_NODES      = 16,
    parameter ABORT_BEATS      = 48,
    parameter ROW_BEATS_MAX    = 64,
    parameter STREAM_BEATS_MAX = 8
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        burst_valid,
    input wire [      `LG_ADDR_W-7:0] burst_addr,
    input wire [     `LG_BEATS_W-1:0] burst_beats,
    input wire [     `LG_ENTRY_W-1:0] burst_entry,
    input wire [ `LG_LAND_ADDR_W-1:0] burst_land,
    input wire [     `LG_BEATS_W-1:0] burst_total,
    input wire                        drop_ready,
    input wire [                 2:0] stream_valid,
    input wire [                 2:0] stream_abort,
    input wire [3*(`LG_ADDR_W-6)-1:0] stream_addr,
    input wire [   3*`LG_BEATS_W-1:0] stream_beats,
    input wire [  3*`LG_SR_TAG_W-1:0] stream_tag,
    input wire                        m_axi_arready,
    input wire                        m_axi_rvalid,
    input wire [            ID_W-1:0] m_axi_rid,
    input wire [                 1:0] m_axi_rresp,
    input wire                        m_axi_rlast,
    input wire                        land_hold,
    input wire                        sbeat_ready,
    input wire                        pick,
    input wire                        abort,
    input wire [                 3:0] abort_entries
);

  localparam INFO_W = 1 + `LG_ENTRY_W + `LG_LAND_ADDR_W + `LG_BEATS_W;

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
  wire [`LG_NUM_ENTRIES-1:0] entry_orphan;

  lg_fetch_port #(
      .NUM_NODES     (NODES),
      .NODE_W        (NODE_W),
      .NUM_IDS       (IDS),
      .ID_W          (ID_W),
      .ID_COUNT_W    (SEQ_W),
      .ROW_NODE_LIMIT(ROW_NODE_LIMIT),
      .ROW_BEAT_LIMIT(ROW_BEAT_LIMIT),
      .ROW_BEAT_W    (ROW_BEAT_W),
      .STREAM_LIMIT  (STREAM_LIMIT),
      .ABORT_NODES   (ABORT_NODES),
      .ABORT_BEATS   (ABORT_BEATS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (burst_valid),
      .burst_ready  (burst_ready),
      .burst_addr   (burst_addr),
      .burst_beats  (burst_beats),
      .burst_entry  (burst_entry),
      .burst_land   (burst_land),
      .burst_total  (burst_total),
      .entry_orphan (entry_orphan),
      .drop_valid   (drop_valid),
      .drop_ready   (drop_ready),
      .drop_entry   (drop_entry),
      .drop_beats   (drop_beats),
      .drop_total   (drop_total),
      .stream_valid (stream_valid),
      .stream_abort (stream_abort),
      .stream_ready (stream_ready),
      .stream_addr  (stream_addr),
      .stream_beats (stream_beats),
      .stream_tag   (stream_tag),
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
      .m_axi_rresp  (m_axi_rresp),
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

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Events inside the port. Nothing is taken in a reset cycle, because lg_top
  // forces every valid and ready low then.
  wire                     ar_load = rst_n && u_dut.ar_load;
  wire [       NODE_W-1:0] new_node = u_dut.free_node;
  wire [         ID_W-1:0] new_id = u_dut.load_id;
  wire [              6:0] new_beats = u_dut.load_beats;
  wire                     new_row = u_dut.take_row;
  wire                     r_take = rst_n && m_axi_rvalid && m_axi_rready;
  wire                     r_pop = r_take && m_axi_rlast;
  wire [       NODE_W-1:0] r_node = u_dut.r_node;
  wire                     ar_fire = rst_n && m_axi_arvalid && m_axi_arready;

  // Model of the node pool. The tables are flat vectors, read through wire
  // views, so that Yosys keeps them as flops instead of memories.
  reg  [        NODES-1:0] busy;
  reg  [        NODES-1:0] node_row;
  reg  [   NODES*ID_W-1:0] node_id_bits;
  reg  [  NODES*SEQ_W-1:0] node_seq_bits;
  reg  [      NODES*6-1:0] node_len_bits;
  reg  [    IDS*SEQ_W-1:0] alloc_bits;
  reg  [    IDS*SEQ_W-1:0] pop_bits;
  reg  [        IDS*6-1:0] beat_bits;
  reg  [    IDS*SEQ_W-1:0] issued_bits;
  reg                      live_seen;

  wire [         ID_W-1:0] node_id                 [0:NODES-1];
  wire [        SEQ_W-1:0] node_seq                [0:NODES-1];
  wire [              5:0] node_len                [0:NODES-1];
  wire [        SEQ_W-1:0] alloc_count             [  0:IDS-1];
  wire [        SEQ_W-1:0] pop_count               [  0:IDS-1];
  wire [              5:0] beat_count              [  0:IDS-1];
  wire [        SEQ_W-1:0] issued                  [  0:IDS-1];

  genvar v;
  generate
    for (v = 0; v < NODES; v = v + 1) begin : g_node_view
      assign node_id[v]    = node_id_bits[v*ID_W+:ID_W];
      assign node_seq[v]   = node_seq_bits[v*SEQ_W+:SEQ_W];
      assign node_len[v]   = node_len_bits[v*6+:6];
    end
    for (v = 0; v < IDS; v = v + 1) begin : g_id_view
      assign alloc_count[v] = alloc_bits[v*SEQ_W+:SEQ_W];
      assign pop_count[v]   = pop_bits[v*SEQ_W+:SEQ_W];
      assign beat_count[v]  = beat_bits[v*6+:6];
      assign issued[v]      = issued_bits[v*SEQ_W+:SEQ_W];
    end
  endgenerate

  wire    [SEQ_W-1:0] new_seq = alloc_count[new_id];

  integer             k;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy        <= {NODES{1'b0}};
      live_seen   <= 1'b0;
      alloc_bits  <= 0;
      pop_bits    <= 0;
      beat_bits   <= 0;
      issued_bits <= 0;
    end else begin
      live_seen <= 1'b1;
      for (k = 0; k < NODES; k = k + 1) begin
        if (ar_load && new_node == k) begin
          busy[k] <= 1'b1;
          node_row[k] <= new_row;
          node_id_bits[k*ID_W+:ID_W] <= new_id;
          node_seq_bits[k*SEQ_W+:SEQ_W] <= new_seq;
          node_len_bits[k*6+:6] <= new_beats - 1'b1;
        end else if (r_pop && r_node == k) begin
          busy[k] <= 1'b0;
        end
      end
      for (k = 0; k < IDS; k = k + 1) begin
        if (ar_load && new_id == k) alloc_bits[k*SEQ_W+:SEQ_W] <= alloc_count[k] + 1'b1;
        if (r_take && m_axi_rid == k)
          beat_bits[k*6+:6] <= m_axi_rlast ? 6'd0 : beat_count[k] + 1'b1;
        if (r_pop && m_axi_rid == k) pop_bits[k*SEQ_W+:SEQ_W] <= pop_count[k] + 1'b1;
        issued_bits[k*SEQ_W+:SEQ_W] <= issued[k] + (ar_fire && m_axi_arid == k) - (r_pop && m_axi_rid == k);
      end
    end
  end

  // What the fetch unit and the memory promise. Row bursts hold 1 to
  // ROW_BEATS_MAX beats and stream reads 1 to STREAM_BEATS_MAX. The memory
  // answers only bursts whose AR it has taken, in order per ID, with exactly
  // ARLEN + 1 beats.
  wire [NODE_W-1:0] head_node = u_dut.id_head_reg[m_axi_rid];
  integer c;

  always @(*) begin
    if (reset_seen && rst_n) begin
      assume (burst_beats >= 1 && burst_beats <= ROW_BEATS_MAX);
      for (c = 0; c < 3; c = c + 1) begin
        assume (stream_beats[c*`LG_BEATS_W+:`LG_BEATS_W] >= 1);
        assume (stream_beats[c*`LG_BEATS_W+:`LG_BEATS_W] <= STREAM_BEATS_MAX);
      end
      if (m_axi_rvalid) begin
        assume (issued[m_axi_rid] != 0);
        assume (m_axi_rlast == (beat_count[m_axi_rid] == node_len[head_node]));
      end
    end
  end

  // One burst followed from its AR to its landing beats
  reg trk_active;
  reg [NODE_W-1:0] trk_node;
  reg [ID_W-1:0] trk_id;
  reg [SEQ_W-1:0] trk_seq;
  reg [5:0] trk_len;
  reg [INFO_W-1:0] trk_info;
  reg [5:0] trk_beat;
  reg t1_valid;
  reg [5:0] t1_beat;
  reg [INFO_W-1:0] t1_info;
  reg t1_last;
  reg t2_valid;
  reg [5:0] t2_beat;
  reg [INFO_W-1:0] t2_info;

  wire                       trk_beat_now = trk_active && r_take && (m_axi_rid == trk_id) && (pop_count[trk_id] == trk_seq);

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_active <= 1'b0;
      t1_valid   <= 1'b0;
      t2_valid   <= 1'b0;
    end else begin
      if (!trk_active && ar_load && pick) begin
        trk_active <= 1'b1;
        trk_node   <= new_node;
        trk_id     <= new_id;
        trk_seq    <= new_seq;
        trk_len    <= new_beats - 1'b1;
        trk_info   <= u_dut.load_info;
        trk_beat   <= 0;
      end else if (trk_beat_now) begin
        trk_beat <= trk_beat + 1'b1;
        if (m_axi_rlast) trk_active <= 1'b0;
      end
      t1_valid <= trk_beat_now;
      t1_beat  <= trk_beat;
      t1_info  <= trk_info;
      t1_last  <= m_axi_rlast;
      t2_valid <= t1_valid && !t1_info[INFO_W-1];
      t2_beat  <= t1_beat;
      t2_info  <= t1_info;
    end
  end

  // Nodes in use, by the model
  integer busy_count;
  integer n;

  always @(*) begin
    busy_count = 0;
    for (n = 0; n < NODES; n = n + 1) busy_count = busy_count + busy[n];
  end

  wire abort_wants = (stream_valid & stream_abort) != 3'b000;
  wire [8:0] stream_after = u_dut.stream_beats_reg + new_beats;

  // Properties
  always @(*) begin
    if (reset_seen) begin
      // A node is handed out only when free
      if (ar_load) assert (!busy[new_node]);

      // Every R beat belongs to the oldest burst of its ID
      if (r_take) begin
        assert (busy[r_node]);
        assert (node_id[r_node] == m_axi_rid);
        assert (node_seq[r_node] == pop_count[m_axi_rid]);
      end

      // Row budget
      assert (u_dut.row_nodes_reg <= ROW_NODE_LIMIT);
      assert (u_dut.row_beats_reg <= ROW_BEAT_LIMIT);

      // Stream budget, of which other queues leave ABORT_BEATS beats and
      // ABORT_NODES nodes to the queues in abort
      assert (u_dut.stream_beats_reg <= STREAM_LIMIT);
      assert (u_dut.nodes_used_reg == busy_count);
      if (ar_load && !(u_dut.take_stream && abort_wants)) assert (busy_count < NODES - ABORT_NODES);
      if (ar_load && u_dut.take_stream && !abort_wants) assert (stream_after <= STREAM_LIMIT - ABORT_BEATS);

      // A stream request of a queue in abort goes first
      if (ar_load && u_dut.take_stream && abort_wants) assert (stream_abort[u_dut.stream_index]);

      // The stream FIFO never refuses a beat
      if (u_dut.r1_valid_reg && u_dut.r1_info[INFO_W-1]) assert (u_dut.sfifo_ready);

      // RREADY stays low in the first cycle after reset
      if (m_axi_rready) assert (live_seen);

      // AR is legal and held until taken
      if (m_axi_arvalid) assert (m_axi_arlen <= 8'd63);

      // The followed burst reaches read stage one and the landing port
      if (trk_beat_now) assert (m_axi_rlast == (trk_beat == trk_len));
      if (t1_valid) begin
        assert (u_dut.r1_valid_reg);
        assert (u_dut.r1_info == t1_info);
        assert (u_dut.r1_beat_reg == t1_beat);
        assert (u_dut.r1_last_reg == t1_last);
      end
      if (t2_valid) begin
        assert (land_valid);
        assert (land_entry == t2_info[INFO_W-2-:`LG_ENTRY_W]);
        assert (land_addr == t2_info[`LG_BEATS_W+`LG_LAND_ADDR_W-1-:`LG_LAND_ADDR_W] + t2_beat);
        assert (land_beats == t2_info[`LG_BEATS_W-1:0]);
      end
    end
  end

  // AR payload is held while ARVALID waits
  reg            ar_wait;
  reg [ID_W-1:0] ar_wait_id;
  reg [63:0] ar_wait_addr;
  reg [ 7:0] ar_wait_len;

  always @(posedge clk) begin
    ar_wait      <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_wait_id   <= m_axi_arid;
    ar_wait_addr <= m_axi_araddr;
    ar_wait_len  <= m_axi_arlen;
  end

  always @(*) begin
    if (reset_seen && rst_n && ar_wait) begin
      assert (m_axi_arvalid);
      assert (m_axi_arid == ar_wait_id && m_axi_araddr == ar_wait_addr && m_axi_arlen == ar_wait_len);
    end
  end

  // Abort of entries 0 to 3, once, after which they stay orphans
  reg       aborted;
  reg [3:0] orphan;

  assign entry_orphan = {{(`LG_NUM_ENTRIES - 4) {1'b0}}, orphan};

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      orphan  <= 4'b0000;
    end else if (abort && !aborted) begin
      aborted <= 1'b1;
      orphan  <= abort_entries;
    end
  end

  // Reachability
  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (t2_valid && t2_beat == 1);
      cover (r_pop && ar_load);
      cover (t1_valid && t1_info[INFO_W-1] && t1_last);
      cover (ar_load && u_dut.take_stream && abort_wants && busy_count >= NODES - ABORT_NODES);
    end
  end

endmodule
