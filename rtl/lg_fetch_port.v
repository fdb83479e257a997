`include "lg_defines.vh"

// One AXI read port of the fetch unit. Every burst, row or stream, takes a
// read node when its AR is loaded and gives it back at RLAST. The nodes of
// one ID form a linked FIFO, because AXI returns the bursts of an ID in
// order, so an R beat always belongs to the head node of its ID. Row bursts
// may hold at most 208 nodes and 256 outstanding beats, and stream reads at
// most 128 beats. Stream reads of queues in abort go ahead of every other
// read, and only they may use the last 16 nodes and the last 48 stream beats,
// so they do not wait for the reads of running queues to come back. A queued
// row burst of an orphan entry is dropped without a node and its beats are
// reported on drop_*.
module lg_fetch_port #(
    parameter NUM_NODES      = 256,
    parameter NODE_W         = 8,
    parameter NUM_IDS        = 64,
    parameter ID_W           = `LG_RD_ID_W,
    parameter ID_COUNT_W     = 9,
    parameter ROW_NODE_LIMIT = 208,
    parameter ROW_BEAT_LIMIT = 256,
    parameter ROW_BEAT_W     = 9,
    parameter STREAM_LIMIT   = 128,
    parameter STREAM_W       = 8,
    parameter ABORT_NODES    = 16,
    parameter ABORT_BEATS    = 48,
    parameter BURST_DEPTH    = 4,
    parameter BURST_ADDR_W   = 2,
    parameter SFIFO_DEPTH    = 4,
    parameter SFIFO_ADDR_W   = 2
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        burst_valid,
    output wire                        burst_ready,
    input  wire [      `LG_ADDR_W-7:0] burst_addr,
    input  wire [     `LG_BEATS_W-1:0] burst_beats,
    input  wire [     `LG_ENTRY_W-1:0] burst_entry,
    input  wire [ `LG_LAND_ADDR_W-1:0] burst_land,
    input  wire [     `LG_BEATS_W-1:0] burst_total,
    input  wire [ `LG_NUM_ENTRIES-1:0] entry_orphan,
    output wire                        drop_valid,
    input  wire                        drop_ready,
    output wire [     `LG_ENTRY_W-1:0] drop_entry,
    output wire [     `LG_BEATS_W-1:0] drop_beats,
    output wire [     `LG_BEATS_W-1:0] drop_total,
    input  wire [                 2:0] stream_valid,
    input  wire [                 2:0] stream_abort,
    output wire [                 2:0] stream_ready,
    input  wire [3*(`LG_ADDR_W-6)-1:0] stream_addr,
    input  wire [   3*`LG_BEATS_W-1:0] stream_beats,
    input  wire [  3*`LG_SR_TAG_W-1:0] stream_tag,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [            ID_W-1:0] m_axi_arid,
    output wire [      `LG_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [            ID_W-1:0] m_axi_rid,
    input  wire [      `LG_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        land_hold,
    output wire                        land_valid,
    output wire [     `LG_ENTRY_W-1:0] land_entry,
    output wire [ `LG_LAND_ADDR_W-1:0] land_addr,
    output wire [      `LG_DATA_W-1:0] land_data,
    output wire [                 1:0] land_resp,
    output wire [     `LG_BEATS_W-1:0] land_beats,
    output wire                        sbeat_valid,
    input  wire                        sbeat_ready,
    output wire [ `LG_SR_CLIENT_W-1:0] sbeat_client,
    output wire [    `LG_SR_TAG_W-1:0] sbeat_tag,
    output wire [      `LG_DATA_W-1:0] sbeat_data,
    output wire [                 1:0] sbeat_resp,
    output wire                        sbeat_last
);

    localparam PAGE_ADDR_W = `LG_ADDR_W - 6;
    localparam INFO_W = 1 + `LG_ENTRY_W + `LG_LAND_ADDR_W + `LG_BEATS_W;
    localparam SBEAT_W = `LG_SR_CLIENT_W + `LG_SR_TAG_W + `LG_DATA_W + 2 + 1;

    integer                       i;

    // AR register
    reg                           ar_valid_reg;
    reg     [           ID_W-1:0] ar_id_reg;
    reg     [    PAGE_ADDR_W-1:0] ar_addr_reg;
    reg     [                7:0] ar_len_reg;
    reg                           live_reg;

    // Node and ID pools
    reg     [      NUM_NODES-1:0] node_free_reg;
    reg     [         NODE_W-1:0] node_next_reg    [0:NUM_NODES-1];
    reg     [         NODE_W-1:0] id_head_reg      [  0:NUM_IDS-1];
    reg     [         NODE_W-1:0] id_tail_reg      [  0:NUM_IDS-1];
    reg     [     ID_COUNT_W-1:0] id_count_reg     [  0:NUM_IDS-1];
    reg     [                5:0] id_beat_reg      [  0:NUM_IDS-1];
    reg     [           ID_W-1:0] id_rotate_reg;
    reg     [         NODE_W-1:0] row_nodes_reg;
    reg     [     ROW_BEAT_W-1:0] row_beats_reg;
    reg     [       STREAM_W-1:0] stream_beats_reg;
    reg     [           NODE_W:0] nodes_used_reg;

    // R pipeline
    reg                           r1_valid_reg;
    reg     [     `LG_DATA_W-1:0] r1_data_reg;
    reg     [                1:0] r1_resp_reg;
    reg                           r1_last_reg;
    reg     [                5:0] r1_beat_reg;
    reg                           land_valid_reg;
    reg     [    `LG_ENTRY_W-1:0] land_entry_reg;
    reg     [`LG_LAND_ADDR_W-1:0] land_addr_reg;
    reg     [     `LG_DATA_W-1:0] land_data_reg;
    reg     [                1:0] land_resp_reg;
    reg     [    `LG_BEATS_W-1:0] land_beats_reg;

    // Free node and idle ID
    wire    [         NODE_W-1:0] free_node;
    wire                          free_found;
    reg     [        NUM_IDS-1:0] id_idle;
    wire    [           ID_W-1:0] idle_lowest;
    wire                          idle_found;
    wire    [           ID_W-1:0] idle_id;

    lg_lowest #(
        .N(NUM_NODES),
        .W(NODE_W)
    ) u_free_node (
        .bits (node_free_reg),
        .found(free_found),
        .index(free_node)
    );

    always @(*) begin
        for (i = 0; i < NUM_IDS; i = i + 1) begin
            id_idle[i] = (id_count_reg[i] == {ID_COUNT_W{1'b0}});
        end
    end

    lg_lowest #(
        .N(NUM_IDS),
        .W(ID_W)
    ) u_idle_id (
        .bits (id_idle),
        .found(idle_found),
        .index(idle_lowest)
    );

    assign idle_id = idle_found ? idle_lowest : id_rotate_reg;

    wire       node_available = free_found;
    wire       take_stream;
    wire       take_row;

    // Stream client choice, requests of a queue in abort first
    wire [2:0] abort_request = stream_valid & stream_abort;
    wire       abort_any = |abort_request;
    wire [2:0] stream_grant;
    wire [1:0] stream_index;
    wire       stream_any;

    lg_rr_arb #(
        .N    (3),
        .IDX_W(2)
    ) u_stream_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (abort_any ? abort_request : stream_valid),
        .advance    (take_stream),
        .grant      (stream_grant),
        .grant_index(stream_index),
        .grant_valid(stream_any)
    );

    // Row burst queue
    localparam BURST_W = PAGE_ADDR_W + 2 * `LG_BEATS_W + `LG_ENTRY_W + `LG_LAND_ADDR_W;

    wire                  bq_valid;
    wire                  bq_ready;
    wire [   BURST_W-1:0] bq_data;
    wire [BURST_ADDR_W:0] bq_count;

    lg_fifo #(
        .WIDTH (BURST_W),
        .DEPTH (BURST_DEPTH),
        .ADDR_W(BURST_ADDR_W)
    ) u_burst_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(burst_valid),
        .s_ready(burst_ready),
        .s_data ({burst_addr, burst_beats, burst_entry, burst_land, burst_total}),
        .m_valid(bq_valid),
        .m_ready(bq_ready),
        .m_data (bq_data),
        .count  (bq_count)
    );

    wire [PAGE_ADDR_W-1:0] bq_addr = bq_data[BURST_W-1-:PAGE_ADDR_W];
    wire [    `LG_BEATS_W-1:0] bq_beats = bq_data[2*`LG_BEATS_W+`LG_ENTRY_W+`LG_LAND_ADDR_W-1-:`LG_BEATS_W];
    wire [    `LG_ENTRY_W-1:0] bq_entry = bq_data[`LG_BEATS_W+`LG_ENTRY_W+`LG_LAND_ADDR_W-1-:`LG_ENTRY_W];
    wire [`LG_LAND_ADDR_W-1:0] bq_land = bq_data[`LG_BEATS_W+`LG_LAND_ADDR_W-1-:`LG_LAND_ADDR_W];
    wire [`LG_BEATS_W-1:0] bq_total = bq_data[`LG_BEATS_W-1:0];

    // AR load decision
    wire ar_load_ok = !ar_valid_reg || m_axi_arready;
    wire [ROW_BEAT_W:0] row_beats_after = {1'b0, row_beats_reg} + {{(ROW_BEAT_W + 1 - `LG_BEATS_W) {1'b0}}, bq_beats};
    wire row_room = (row_nodes_reg < ROW_NODE_LIMIT[NODE_W-1:0]) && (row_beats_after <= ROW_BEAT_LIMIT[ROW_BEAT_W:0]);
    wire bq_orphan = bq_valid && entry_orphan[bq_entry];

    // Stream budget. Other reads leave ABORT_NODES nodes and ABORT_BEATS
    // stream beats to the reads of queues in abort.
    localparam [STREAM_W:0] STREAM_OPEN_LIMIT = STREAM_LIMIT - ABORT_BEATS;
    localparam [NODE_W:0] OPEN_NODES = NUM_NODES - ABORT_NODES;

    wire [2:0] stream_fits;
    wire [2:0] stream_fits_open;

    genvar c;
    generate
        for (c = 0; c < 3; c = c + 1) begin : g_stream_room
            wire [STREAM_W:0] after = {1'b0, stream_beats_reg}
                + {{(STREAM_W + 1 - `LG_BEATS_W) {1'b0}}, stream_beats[c*`LG_BEATS_W+:`LG_BEATS_W]};
            assign stream_fits[c]      = (after <= STREAM_LIMIT[STREAM_W:0]);
            assign stream_fits_open[c] = (after <= STREAM_OPEN_LIMIT);
        end
    endgenerate

    wire nodes_open = (nodes_used_reg < OPEN_NODES);
    wire stream_room = abort_any ? |(stream_grant & stream_fits) : nodes_open && |(stream_grant & stream_fits_open);

    assign take_stream = ar_load_ok && node_available && stream_any && stream_room;
    assign take_row    = ar_load_ok && node_available && nodes_open && !take_stream && bq_valid && !bq_orphan && row_room;
    wire ar_load = take_stream || take_row;

    assign bq_ready     = take_row || (bq_orphan && drop_ready);
    assign stream_ready = take_stream ? stream_grant : 3'b000;

    wire [ PAGE_ADDR_W-1:0] stream_pick_addr = stream_addr[stream_index*PAGE_ADDR_W+:PAGE_ADDR_W];
    wire [ `LG_BEATS_W-1:0] stream_pick_beats = stream_beats[stream_index*`LG_BEATS_W+:`LG_BEATS_W];
    wire [`LG_SR_TAG_W-1:0] stream_pick_tag = stream_tag[stream_index*`LG_SR_TAG_W+:`LG_SR_TAG_W];

    wire [ PAGE_ADDR_W-1:0] load_addr = take_stream ? stream_pick_addr : bq_addr;
    wire [ `LG_BEATS_W-1:0] load_beats = take_stream ? stream_pick_beats : bq_beats;
    wire [        ID_W-1:0] load_id = idle_found ? idle_id : id_rotate_reg;

    // Orphan burst drop
    assign drop_valid = bq_orphan;
    assign drop_entry = bq_entry;
    assign drop_beats = bq_beats;
    assign drop_total = bq_total;

    // Node record: stream flag, then entry, landing address and total beats,
    // or the client and tag of a stream read in the low bits.
    wire [INFO_W-1:0] load_info = take_stream ?
        {1'b1, {(INFO_W - 1 - `LG_SR_CLIENT_W - `LG_SR_TAG_W) {1'b0}}, stream_index, stream_pick_tag} :
        {1'b0, bq_entry, bq_land, bq_total};

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_valid_reg  <= 1'b0;
            id_rotate_reg <= {ID_W{1'b0}};
            live_reg      <= 1'b0;
        end else begin
            live_reg <= 1'b1;
            if (ar_load) begin
                ar_valid_reg  <= 1'b1;
                id_rotate_reg <= id_rotate_reg + 1'b1;
            end else if (m_axi_arready) begin
                ar_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (ar_load) begin
            ar_id_reg  <= load_id;
            ar_len_reg <= {1'b0, load_beats} - 8'd1;
        end
    end

    // The address is reset so that the port address is known from reset on
    always @(posedge clk) begin
        if (!rst_n) begin
            ar_addr_reg <= {PAGE_ADDR_W{1'b0}};
        end else if (ar_load) begin
            ar_addr_reg <= load_addr;
        end
    end

    assign m_axi_arvalid = ar_valid_reg;
    assign m_axi_arid    = ar_id_reg;
    assign m_axi_araddr  = {ar_addr_reg, 6'd0};
    assign m_axi_arlen   = ar_len_reg;
    assign m_axi_arsize  = `LG_AXI_SIZE_64B;
    assign m_axi_arburst = `LG_AXI_BURST_INCR;
    assign m_axi_arcache = 4'b0011;
    assign m_axi_arprot  = 3'b000;

    // R beat acceptance
    wire [SFIFO_ADDR_W:0] sfifo_count;
    wire rready = live_reg && !land_hold && (sfifo_count <= SFIFO_DEPTH[SFIFO_ADDR_W:0] - 2'd2);
    wire r_take = m_axi_rvalid && rready;
    wire r_pop = r_take && m_axi_rlast;
    wire [NODE_W-1:0] r_node = id_head_reg[m_axi_rid];

    assign m_axi_rready = rready;

    // Node records
    wire [INFO_W-1:0] r1_info;

    lg_ram_1r1w #(
        .WIDTH (INFO_W),
        .DEPTH (NUM_NODES),
        .ADDR_W(NODE_W),
        .GROUPS(1)
    ) u_node_ram (
        .clk    (clk),
        .wr_en  (ar_load),
        .wr_mask(1'b1),
        .wr_addr(free_node),
        .wr_data(load_info),
        .rd_en  (r_take),
        .rd_addr(r_node),
        .rd_data(r1_info)
    );

    // Per-ID linked FIFOs
    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < NUM_IDS; i = i + 1) begin
                id_count_reg[i] <= {ID_COUNT_W{1'b0}};
                id_beat_reg[i]  <= 6'd0;
            end
            node_free_reg <= {NUM_NODES{1'b1}};
        end else begin
            if (r_take) begin
                id_beat_reg[m_axi_rid] <= m_axi_rlast ? 6'd0 : id_beat_reg[m_axi_rid] + 6'd1;
            end

            for (i = 0; i < NUM_IDS; i = i + 1) begin
                if ((ar_load && load_id == i[ID_W-1:0]) && !(r_pop && m_axi_rid == i[ID_W-1:0])) begin
                    id_count_reg[i] <= id_count_reg[i] + 1'b1;
                end else if (!(ar_load && load_id == i[ID_W-1:0]) && (r_pop && m_axi_rid == i[ID_W-1:0])) begin
                    id_count_reg[i] <= id_count_reg[i] - 1'b1;
                end
            end

            for (i = 0; i < NUM_NODES; i = i + 1) begin
                if (ar_load && free_node == i[NODE_W-1:0]) begin
                    node_free_reg[i] <= 1'b0;
                end else if (r_pop && r_node == i[NODE_W-1:0]) begin
                    node_free_reg[i] <= 1'b1;
                end
            end
        end
    end

    // A push onto an ID whose only node leaves in the same cycle becomes the
    // new head, so the push is written after the pop.
    always @(posedge clk) begin
        if (r_pop) begin
            id_head_reg[m_axi_rid] <= node_next_reg[r_node];
        end
        if (ar_load) begin
            id_tail_reg[load_id] <= free_node;
            if (id_count_reg[load_id] == {ID_COUNT_W{1'b0}} ||
                (r_pop && m_axi_rid == load_id && id_count_reg[load_id] == {{(ID_COUNT_W - 1) {1'b0}}, 1'b1})) begin
                id_head_reg[load_id] <= free_node;
            end else begin
                node_next_reg[id_tail_reg[load_id]] <= free_node;
            end
        end
    end

    // Row and stream budgets
    wire r1_row = r1_valid_reg && !r1_info[INFO_W-1];
    wire r1_stream = r1_valid_reg && r1_info[INFO_W-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            row_nodes_reg    <= {NODE_W{1'b0}};
            row_beats_reg    <= {ROW_BEAT_W{1'b0}};
            stream_beats_reg <= {STREAM_W{1'b0}};
            nodes_used_reg   <= {(NODE_W + 1) {1'b0}};
        end else begin
            row_nodes_reg <= row_nodes_reg + {{(NODE_W - 1) {1'b0}}, take_row}
                             - {{(NODE_W - 1) {1'b0}}, r1_row && r1_last_reg};
            row_beats_reg <= row_beats_reg + (take_row ? {{(ROW_BEAT_W - `LG_BEATS_W) {1'b0}}, bq_beats} : {ROW_BEAT_W{1'b0}})
                             - {{(ROW_BEAT_W - 1) {1'b0}}, r1_row};
            stream_beats_reg <= stream_beats_reg
                                + (take_stream ? {{(STREAM_W - `LG_BEATS_W) {1'b0}}, load_beats} : {STREAM_W{1'b0}})
                                - {{(STREAM_W - 1) {1'b0}}, r1_stream};
            nodes_used_reg <= nodes_used_reg + {{NODE_W{1'b0}}, ar_load} - {{NODE_W{1'b0}}, r_pop};
        end
    end

    // R stage one
    always @(posedge clk) begin
        if (!rst_n) begin
            r1_valid_reg <= 1'b0;
        end else begin
            r1_valid_reg <= r_take;
        end
    end

    always @(posedge clk) begin
        if (r_take) begin
            r1_data_reg <= m_axi_rdata;
            r1_resp_reg <= m_axi_rresp;
            r1_last_reg <= m_axi_rlast;
            r1_beat_reg <= id_beat_reg[m_axi_rid];
        end
    end

    // Landing beat
    wire [    `LG_ENTRY_W-1:0] r1_entry = r1_info[INFO_W-2-:`LG_ENTRY_W];
    wire [`LG_LAND_ADDR_W-1:0] r1_land = r1_info[`LG_BEATS_W+`LG_LAND_ADDR_W-1-:`LG_LAND_ADDR_W];
    wire [    `LG_BEATS_W-1:0] r1_total = r1_info[`LG_BEATS_W-1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            land_valid_reg <= 1'b0;
        end else begin
            land_valid_reg <= r1_row;
        end
    end

    always @(posedge clk) begin
        if (r1_row) begin
            land_entry_reg <= r1_entry;
            land_addr_reg  <= r1_land + {{(`LG_LAND_ADDR_W - 6) {1'b0}}, r1_beat_reg};
            land_data_reg  <= r1_data_reg;
            land_resp_reg  <= r1_resp_reg;
            land_beats_reg <= r1_total;
        end
    end

    assign land_valid = land_valid_reg;
    assign land_entry = land_entry_reg;
    assign land_addr  = land_addr_reg;
    assign land_data  = land_data_reg;
    assign land_resp  = land_resp_reg;
    assign land_beats = land_beats_reg;

    // Stream beats
    wire [SBEAT_W-1:0] sbeat_data_all;
    wire               sfifo_ready;

    lg_fifo #(
        .WIDTH (SBEAT_W),
        .DEPTH (SFIFO_DEPTH),
        .ADDR_W(SFIFO_ADDR_W)
    ) u_stream_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(r1_stream),
        .s_ready(sfifo_ready),
        .s_data({r1_info[`LG_SR_CLIENT_W+`LG_SR_TAG_W-1:0], r1_data_reg, r1_resp_reg, r1_last_reg}),
        .m_valid(sbeat_valid),
        .m_ready(sbeat_ready),
        .m_data(sbeat_data_all),
        .count(sfifo_count)
    );

    assign sbeat_client = sbeat_data_all[SBEAT_W-1-:`LG_SR_CLIENT_W];
    assign sbeat_tag    = sbeat_data_all[SBEAT_W-1-`LG_SR_CLIENT_W-:`LG_SR_TAG_W];
    assign sbeat_data   = sbeat_data_all[`LG_DATA_W+2:3];
    assign sbeat_resp   = sbeat_data_all[2:1];
    assign sbeat_last   = sbeat_data_all[0];

    /* verilator lint_off UNUSEDSIGNAL */
    // The stream FIFO never refuses a beat, because RREADY reserves its room
    wire unused_port = sfifo_ready ^ (|bq_count);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
