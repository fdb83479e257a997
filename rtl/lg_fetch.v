`include "lg_defines.vh"

module lg_fetch (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       m_axi_rd0_arvalid,
    input  wire                       m_axi_rd0_arready,
    output wire [    `LG_RD_ID_W-1:0] m_axi_rd0_arid,
    output wire [     `LG_ADDR_W-1:0] m_axi_rd0_araddr,
    output wire [                7:0] m_axi_rd0_arlen,
    output wire [                2:0] m_axi_rd0_arsize,
    output wire [                1:0] m_axi_rd0_arburst,
    output wire [                3:0] m_axi_rd0_arcache,
    output wire [                2:0] m_axi_rd0_arprot,
    input  wire                       m_axi_rd0_rvalid,
    output wire                       m_axi_rd0_rready,
    input  wire [    `LG_RD_ID_W-1:0] m_axi_rd0_rid,
    input  wire [     `LG_DATA_W-1:0] m_axi_rd0_rdata,
    input  wire [                1:0] m_axi_rd0_rresp,
    input  wire                       m_axi_rd0_rlast,
    output wire                       m_axi_rd1_arvalid,
    input  wire                       m_axi_rd1_arready,
    output wire [    `LG_RD_ID_W-1:0] m_axi_rd1_arid,
    output wire [     `LG_ADDR_W-1:0] m_axi_rd1_araddr,
    output wire [                7:0] m_axi_rd1_arlen,
    output wire [                2:0] m_axi_rd1_arsize,
    output wire [                1:0] m_axi_rd1_arburst,
    output wire [                3:0] m_axi_rd1_arcache,
    output wire [                2:0] m_axi_rd1_arprot,
    input  wire                       m_axi_rd1_rvalid,
    output wire                       m_axi_rd1_rready,
    input  wire [    `LG_RD_ID_W-1:0] m_axi_rd1_rid,
    input  wire [     `LG_DATA_W-1:0] m_axi_rd1_rdata,
    input  wire [                1:0] m_axi_rd1_rresp,
    input  wire                       m_axi_rd1_rlast,
    input  wire                       abort_valid,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_active,
    output wire [ `LG_NUM_QUEUES-1:0] fetch_q_busy,
    input  wire                       geo_wr_valid,
    input  wire [    `LG_TABLE_W-1:0] geo_wr_table,
    input  wire                       geo_wr_slot,
    input  wire [     `LG_ADDR_W-1:0] geo_wr_base,
    input  wire [               31:0] geo_wr_stride,
    output wire                       fetch_init_done,
    input  wire                       sq_req_valid,
    output wire                       sq_req_ready,
    input  wire [     `LG_ADDR_W-1:0] sq_req_addr,
    input  wire [    `LG_BEATS_W-1:0] sq_req_beats,
    input  wire [   `LG_SR_TAG_W-1:0] sq_req_tag,
    input  wire [    `LG_QUEUE_W-1:0] sq_req_queue,
    input  wire                       si_req_valid,
    output wire                       si_req_ready,
    input  wire [     `LG_ADDR_W-1:0] si_req_addr,
    input  wire [    `LG_BEATS_W-1:0] si_req_beats,
    input  wire [   `LG_SR_TAG_W-1:0] si_req_tag,
    input  wire [    `LG_QUEUE_W-1:0] si_req_queue,
    input  wire                       su_req_valid,
    output wire                       su_req_ready,
    input  wire [     `LG_ADDR_W-1:0] su_req_addr,
    input  wire [    `LG_BEATS_W-1:0] su_req_beats,
    input  wire [   `LG_SR_TAG_W-1:0] su_req_tag,
    input  wire [    `LG_QUEUE_W-1:0] su_req_queue,
    output wire                       sr_valid,
    output wire [`LG_SR_CLIENT_W-1:0] sr_client,
    output wire [   `LG_SR_TAG_W-1:0] sr_tag,
    output wire [     `LG_DATA_W-1:0] sr_data,
    output wire [                1:0] sr_resp,
    output wire                       sr_last,
    input  wire                       fq_valid,
    output wire                       fq_ready,
    input  wire [    `LG_ENTRY_W-1:0] fq_entry,
    input  wire [    `LG_TABLE_W-1:0] fq_table,
    input  wire                       fq_gen_slot,
    input  wire [      `LG_ROW_W-1:0] fq_row,
    input  wire [    `LG_CHUNK_W-1:0] fq_chunk,
    input  wire [    `LG_BEATS_W-1:0] fq_beats,
    input  wire                       fq_drop_valid,
    output wire                       fq_drop_ready,
    input  wire [    `LG_ENTRY_W-1:0] fq_drop_entry,
    input  wire [    `LG_BEATS_W-1:0] fq_drop_beats,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire [`LG_NUM_ENTRIES-1:0] entry_nofill,
    output wire                       l0_valid,
    output wire [    `LG_ENTRY_W-1:0] l0_entry,
    output wire [`LG_LAND_ADDR_W-1:0] l0_addr,
    output wire [     `LG_DATA_W-1:0] l0_data,
    output wire [                1:0] l0_resp,
    output wire [    `LG_BEATS_W-1:0] l0_beats,
    output wire                       l1_valid,
    output wire [    `LG_ENTRY_W-1:0] l1_entry,
    output wire [`LG_LAND_ADDR_W-1:0] l1_addr,
    output wire [     `LG_DATA_W-1:0] l1_data,
    output wire [                1:0] l1_resp,
    output wire [    `LG_BEATS_W-1:0] l1_beats,
    input  wire                       l0_hold,
    input  wire                       l1_hold,
    output wire                       drop_valid,
    output wire [    `LG_ENTRY_W-1:0] drop_entry,
    output wire [    `LG_BEATS_W-1:0] drop_beats,
    output wire [    `LG_BEATS_W-1:0] drop_total
);

    localparam PAGE_ADDR_W = `LG_ADDR_W - 6;
    localparam GEO_W = `LG_ADDR_W + 32;
    localparam GEO_ADDR_W = `LG_TABLE_W + 1;

    // Row address
    //
    // A0 holds the request while the geometry RAM is read, A1 registers base
    // and stride, row x stride is split into four 16 x 16 products in A2 and
    // summed in A3. The 64-bit base add has a stage of its own (A4) because it
    // does not fit behind the product sum in one cycle.
    reg a0_valid_reg;
    reg [`LG_ENTRY_W-1:0] a0_entry_reg;
    reg [`LG_CHUNK_W-1:0] a0_chunk_reg;
    reg [`LG_BEATS_W-1:0] a0_beats_reg;
    reg [`LG_ROW_W-1:0] a0_row_reg;

    reg a1_valid_reg;
    reg [`LG_ENTRY_W-1:0] a1_entry_reg;
    reg [`LG_CHUNK_W-1:0] a1_chunk_reg;
    reg [`LG_BEATS_W-1:0] a1_beats_reg;
    reg [`LG_ROW_W-1:0] a1_row_reg;
    reg [31:0] a1_stride_reg;
    reg [`LG_ADDR_W-1:0] a1_base_reg;

    reg a2_valid_reg;
    reg [`LG_ENTRY_W-1:0] a2_entry_reg;
    reg [`LG_CHUNK_W-1:0] a2_chunk_reg;
    reg [`LG_BEATS_W-1:0] a2_beats_reg;
    reg [`LG_ADDR_W-1:0] a2_base_reg;
    reg [31:0] a2_low_low_reg;
    reg [31:0] a2_low_high_reg;
    reg [31:0] a2_high_low_reg;
    reg [31:0] a2_high_high_reg;

    reg a3_valid_reg;
    reg [`LG_ENTRY_W-1:0] a3_entry_reg;
    reg [`LG_CHUNK_W-1:0] a3_chunk_reg;
    reg [`LG_BEATS_W-1:0] a3_beats_reg;
    reg [`LG_ADDR_W-1:0] a3_base_reg;
    reg [`LG_ADDR_W-1:0] a3_offset_reg;

    reg a4_valid_reg;
    reg [`LG_ENTRY_W-1:0] a4_entry_reg;
    reg [`LG_CHUNK_W-1:0] a4_chunk_reg;
    reg [`LG_BEATS_W-1:0] a4_beats_reg;
    reg [PAGE_ADDR_W-1:0] a4_addr_reg;

    // Burst split
    reg split_valid_reg;
    reg [PAGE_ADDR_W-1:0] split_addr_reg;
    reg [`LG_BEATS_W-1:0] split_left_reg;
    reg [`LG_LAND_ADDR_W-1:0] split_land_reg;
    reg [`LG_ENTRY_W-1:0] split_entry_reg;
    reg [`LG_BEATS_W-1:0] split_total_reg;

    // Orphan flags, one per stage, set a cycle after entry_orphan rises
    reg a0_orphan_reg;
    reg a1_orphan_reg;
    reg a2_orphan_reg;
    reg a3_orphan_reg;
    reg a4_orphan_reg;
    reg split_orphan_reg;

    wire [1:0] burst_ready;
    wire split_port = ^split_addr_reg[PAGE_ADDR_W-1:6];
    wire [`LG_BEATS_W-1:0] page_left = 7'd64 - {1'b0, split_addr_reg[5:0]};
    wire [`LG_BEATS_W-1:0] burst_beats = (split_left_reg < page_left) ? split_left_reg : page_left;
    wire split_live = split_valid_reg && !split_orphan_reg;
    wire burst_push = split_live && burst_ready[split_port];
    wire split_done = burst_push && (split_left_reg == burst_beats);
    wire split_load_ok = !split_valid_reg || split_done;

    wire a4_ready = !a4_valid_reg || split_load_ok;
    wire a3_ready = !a3_valid_reg || a4_ready;
    wire a2_ready = !a2_valid_reg || a3_ready;
    wire a1_ready = !a1_valid_reg || a2_ready;
    wire a0_ready = !a0_valid_reg || a1_ready;

    assign fq_ready = a0_ready;

    // Orphans in the address stages
    //
    // A flagged request is never pushed to a port. It is removed in place,
    // one per cycle and oldest first, and reported on drop_* like a burst
    // dropped at the head of a burst queue. A stage that moves on in the
    // cycle of its drop hands a bubble to the next one. The flags are looked
    // up from the stage registers and carried along, so neither the pick nor
    // the push waits on the 512-way entry_orphan select.
    wire a0_seen = a0_orphan_reg || entry_orphan[a0_entry_reg];
    wire a1_seen = a1_orphan_reg || entry_orphan[a1_entry_reg];
    wire a2_seen = a2_orphan_reg || entry_orphan[a2_entry_reg];
    wire a3_seen = a3_orphan_reg || entry_orphan[a3_entry_reg];
    wire a4_seen = a4_orphan_reg || entry_orphan[a4_entry_reg];
    wire split_seen = split_orphan_reg || entry_orphan[split_entry_reg];

    wire [5:0] stage_orphan = {
        split_valid_reg && split_orphan_reg,
        a4_valid_reg && a4_orphan_reg,
        a3_valid_reg && a3_orphan_reg,
        a2_valid_reg && a2_orphan_reg,
        a1_valid_reg && a1_orphan_reg,
        a0_valid_reg && a0_orphan_reg
    };
    wire [5:0] stage_pick;
    wire stage_drop_any = (stage_orphan != 6'd0);
    wire stage_drop;

    assign stage_pick[5] = stage_orphan[5];
    assign stage_pick[4] = stage_orphan[4] && !stage_orphan[5];
    assign stage_pick[3] = stage_orphan[3] && (stage_orphan[5:4] == 2'b00);
    assign stage_pick[2] = stage_orphan[2] && (stage_orphan[5:3] == 3'b000);
    assign stage_pick[1] = stage_orphan[1] && (stage_orphan[5:2] == 4'b0000);
    assign stage_pick[0] = stage_orphan[0] && (stage_orphan[5:1] == 5'b00000);

    wire [5:0] stage_clear = stage_drop ? stage_pick : 6'd0;

    wire [`LG_ENTRY_W-1:0] stage_drop_entry = stage_pick[5] ? split_entry_reg
        : stage_pick[4] ? a4_entry_reg : stage_pick[3] ? a3_entry_reg
        : stage_pick[2] ? a2_entry_reg : stage_pick[1] ? a1_entry_reg : a0_entry_reg;
    wire [`LG_BEATS_W-1:0] stage_drop_total = stage_pick[5] ? split_total_reg
        : stage_pick[4] ? a4_beats_reg : stage_pick[3] ? a3_beats_reg
        : stage_pick[2] ? a2_beats_reg : stage_pick[1] ? a1_beats_reg : a0_beats_reg;
    wire [`LG_BEATS_W-1:0] stage_drop_beats = stage_pick[5] ? split_left_reg : stage_drop_total;

    // Geometry per (table, generation slot)
    //
    // Written at each accepted DEFINE and read when a request enters A0. The
    // RAM output holds while A0 stalls, so it stays lined up with A0. A write
    // in the cycle of the read returns the old geometry, which is harmless
    // because the define has marked that slot's entries no-merge and no-fill.
    wire [GEO_W-1:0] geo_data;

    lg_ram_1r1w #(
        .WIDTH (GEO_W),
        .DEPTH (2 * `LG_NUM_TABLES),
        .ADDR_W(GEO_ADDR_W),
        .GROUPS(1)
    ) u_geometry (
        .clk    (clk),
        .wr_en  (rst_n && geo_wr_valid),
        .wr_mask(1'b1),
        .wr_addr({geo_wr_table, geo_wr_slot}),
        .wr_data({geo_wr_stride, geo_wr_base}),
        .rd_en  (a0_ready),
        .rd_addr({fq_table, fq_gen_slot}),
        .rd_data(geo_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            a0_valid_reg    <= 1'b0;
            a1_valid_reg    <= 1'b0;
            a2_valid_reg    <= 1'b0;
            a3_valid_reg    <= 1'b0;
            a4_valid_reg    <= 1'b0;
            split_valid_reg <= 1'b0;
        end else begin
            if (a0_ready) begin
                a0_valid_reg <= fq_valid;
            end else if (stage_clear[0]) begin
                a0_valid_reg <= 1'b0;
            end
            if (a1_ready) begin
                a1_valid_reg <= a0_valid_reg && !stage_clear[0];
            end else if (stage_clear[1]) begin
                a1_valid_reg <= 1'b0;
            end
            if (a2_ready) begin
                a2_valid_reg <= a1_valid_reg && !stage_clear[1];
            end else if (stage_clear[2]) begin
                a2_valid_reg <= 1'b0;
            end
            if (a3_ready) begin
                a3_valid_reg <= a2_valid_reg && !stage_clear[2];
            end else if (stage_clear[3]) begin
                a3_valid_reg <= 1'b0;
            end
            if (a4_ready) begin
                a4_valid_reg <= a3_valid_reg && !stage_clear[3];
            end else if (stage_clear[4]) begin
                a4_valid_reg <= 1'b0;
            end
            if (split_load_ok) begin
                split_valid_reg <= a4_valid_reg && !stage_clear[4];
            end else if (stage_clear[5]) begin
                split_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            a0_orphan_reg    <= 1'b0;
            a1_orphan_reg    <= 1'b0;
            a2_orphan_reg    <= 1'b0;
            a3_orphan_reg    <= 1'b0;
            a4_orphan_reg    <= 1'b0;
            split_orphan_reg <= 1'b0;
        end else begin
            a0_orphan_reg    <= a0_ready ? 1'b0 : a0_seen;
            a1_orphan_reg    <= a1_ready ? a0_seen : a1_seen;
            a2_orphan_reg    <= a2_ready ? a1_seen : a2_seen;
            a3_orphan_reg    <= a3_ready ? a2_seen : a3_seen;
            a4_orphan_reg    <= a4_ready ? a3_seen : a4_seen;
            split_orphan_reg <= split_load_ok ? a4_seen : split_seen;
        end
    end

    always @(posedge clk) begin
        if (a0_ready) begin
            a0_entry_reg <= fq_entry;
            a0_chunk_reg <= fq_chunk;
            a0_beats_reg <= fq_beats;
            a0_row_reg   <= fq_row;
        end
        if (a1_ready) begin
            a1_entry_reg  <= a0_entry_reg;
            a1_chunk_reg  <= a0_chunk_reg;
            a1_beats_reg  <= a0_beats_reg;
            a1_row_reg    <= a0_row_reg;
            a1_stride_reg <= geo_data[`LG_ADDR_W+:32];
            a1_base_reg   <= geo_data[`LG_ADDR_W-1:0];
        end
        if (a2_ready) begin
            a2_entry_reg     <= a1_entry_reg;
            a2_chunk_reg     <= a1_chunk_reg;
            a2_beats_reg     <= a1_beats_reg;
            a2_base_reg      <= a1_base_reg;
            a2_low_low_reg   <= a1_row_reg[15:0] * a1_stride_reg[15:0];
            a2_low_high_reg  <= a1_row_reg[15:0] * a1_stride_reg[31:16];
            a2_high_low_reg  <= a1_row_reg[31:16] * a1_stride_reg[15:0];
            a2_high_high_reg <= a1_row_reg[31:16] * a1_stride_reg[31:16];
        end
        if (a3_ready) begin
            a3_entry_reg <= a2_entry_reg;
            a3_chunk_reg <= a2_chunk_reg;
            a3_beats_reg <= a2_beats_reg;
            a3_base_reg <= a2_base_reg;
            a3_offset_reg <= {32'd0, a2_low_low_reg} + {16'd0, a2_low_high_reg, 16'd0}
                             + {16'd0, a2_high_low_reg, 16'd0} + {a2_high_high_reg, 32'd0};
        end
        if (a4_ready) begin
            a4_entry_reg <= a3_entry_reg;
            a4_chunk_reg <= a3_chunk_reg;
            a4_beats_reg <= a3_beats_reg;
            a4_addr_reg  <= a3_base_reg[`LG_ADDR_W-1:6] + a3_offset_reg[`LG_ADDR_W-1:6]
                            + {{(PAGE_ADDR_W - 1) {1'b0}}, (a3_base_reg[5:0] + a3_offset_reg[5:0]) >= 7'd64};
        end
    end

    // Split at 4 KB
    always @(posedge clk) begin
        if (split_load_ok) begin
            split_addr_reg  <= a4_addr_reg;
            split_left_reg  <= a4_beats_reg;
            split_land_reg  <= {a4_chunk_reg, 1'b0};
            split_entry_reg <= a4_entry_reg;
            split_total_reg <= a4_beats_reg;
        end else if (burst_push) begin
            split_addr_reg <= {split_addr_reg[PAGE_ADDR_W-1:6] + 1'b1, 6'd0};
            split_left_reg <= split_left_reg - burst_beats;
            split_land_reg <= split_land_reg + {{(`LG_LAND_ADDR_W - `LG_BEATS_W) {1'b0}}, burst_beats};
        end
    end

    // Stream read steering by the same address hash
    wire [3*PAGE_ADDR_W-1:0] stream_addr = {
        su_req_addr[`LG_ADDR_W-1:6], si_req_addr[`LG_ADDR_W-1:6], sq_req_addr[`LG_ADDR_W-1:6]
    };
    wire [3*`LG_BEATS_W-1:0] stream_beats = {su_req_beats, si_req_beats, sq_req_beats};
    wire [3*`LG_SR_TAG_W-1:0] stream_tag = {su_req_tag, si_req_tag, sq_req_tag};
    wire [2:0] stream_valid = {su_req_valid, si_req_valid, sq_req_valid};
    wire [2:0] stream_port = {
        ^su_req_addr[`LG_ADDR_W-1:12], ^si_req_addr[`LG_ADDR_W-1:12], ^sq_req_addr[`LG_ADDR_W-1:12]
    };
    wire [3*`LG_QUEUE_W-1:0] stream_queue = {su_req_queue, si_req_queue, sq_req_queue};
    wire [2:0] stream_ready_0;
    wire [2:0] stream_ready_1;

    // A request of a queue in abort, from the broadcast cycle on
    wire [`LG_NUM_QUEUES-1:0] aborting = abort_active | (abort_valid ? abort_mask : {`LG_NUM_QUEUES{1'b0}});
    wire [2:0] stream_abort = {
        aborting[su_req_queue], aborting[si_req_queue], aborting[sq_req_queue]
    };

    assign sq_req_ready = stream_ready_0[0] || stream_ready_1[0];
    assign si_req_ready = stream_ready_0[1] || stream_ready_1[1];
    assign su_req_ready = stream_ready_0[2] || stream_ready_1[2];

    // Ports
    wire [                1:0] port_drop_valid;
    wire [                1:0] port_drop_ready;
    wire [    `LG_ENTRY_W-1:0] port_drop_entry [0:1];
    wire [    `LG_BEATS_W-1:0] port_drop_beats [0:1];
    wire [    `LG_BEATS_W-1:0] port_drop_total [0:1];
    wire                       sbeat_valid_0;
    wire                       sbeat_ready_0;
    wire [`LG_SR_CLIENT_W-1:0] sbeat_client_0;
    wire [   `LG_SR_TAG_W-1:0] sbeat_tag_0;
    wire [     `LG_DATA_W-1:0] sbeat_data_0;
    wire [                1:0] sbeat_resp_0;
    wire                       sbeat_last_0;
    wire                       sbeat_valid_1;
    wire                       sbeat_ready_1;
    wire [`LG_SR_CLIENT_W-1:0] sbeat_client_1;
    wire [   `LG_SR_TAG_W-1:0] sbeat_tag_1;
    wire [     `LG_DATA_W-1:0] sbeat_data_1;
    wire [                1:0] sbeat_resp_1;
    wire                       sbeat_last_1;

    lg_fetch_port u_port0 (
        .clk          (clk),
        .rst_n        (rst_n),
        .burst_valid  (split_live && !split_port),
        .burst_ready  (burst_ready[0]),
        .burst_addr   (split_addr_reg),
        .burst_beats  (burst_beats),
        .burst_entry  (split_entry_reg),
        .burst_land   (split_land_reg),
        .burst_total  (split_total_reg),
        .entry_orphan (entry_orphan),
        .drop_valid   (port_drop_valid[0]),
        .drop_ready   (port_drop_ready[0]),
        .drop_entry   (port_drop_entry[0]),
        .drop_beats   (port_drop_beats[0]),
        .drop_total   (port_drop_total[0]),
        .stream_valid (stream_valid & ~stream_port),
        .stream_abort (stream_abort),
        .stream_ready (stream_ready_0),
        .stream_addr  (stream_addr),
        .stream_beats (stream_beats),
        .stream_tag   (stream_tag),
        .m_axi_arvalid(m_axi_rd0_arvalid),
        .m_axi_arready(m_axi_rd0_arready),
        .m_axi_arid   (m_axi_rd0_arid),
        .m_axi_araddr (m_axi_rd0_araddr),
        .m_axi_arlen  (m_axi_rd0_arlen),
        .m_axi_arsize (m_axi_rd0_arsize),
        .m_axi_arburst(m_axi_rd0_arburst),
        .m_axi_arcache(m_axi_rd0_arcache),
        .m_axi_arprot (m_axi_rd0_arprot),
        .m_axi_rvalid (m_axi_rd0_rvalid),
        .m_axi_rready (m_axi_rd0_rready),
        .m_axi_rid    (m_axi_rd0_rid),
        .m_axi_rdata  (m_axi_rd0_rdata),
        .m_axi_rresp  (m_axi_rd0_rresp),
        .m_axi_rlast  (m_axi_rd0_rlast),
        .land_hold    (l0_hold),
        .land_valid   (l0_valid),
        .land_entry   (l0_entry),
        .land_addr    (l0_addr),
        .land_data    (l0_data),
        .land_resp    (l0_resp),
        .land_beats   (l0_beats),
        .sbeat_valid  (sbeat_valid_0),
        .sbeat_ready  (sbeat_ready_0),
        .sbeat_client (sbeat_client_0),
        .sbeat_tag    (sbeat_tag_0),
        .sbeat_data   (sbeat_data_0),
        .sbeat_resp   (sbeat_resp_0),
        .sbeat_last   (sbeat_last_0)
    );

    lg_fetch_port u_port1 (
        .clk          (clk),
        .rst_n        (rst_n),
        .burst_valid  (split_live && split_port),
        .burst_ready  (burst_ready[1]),
        .burst_addr   (split_addr_reg),
        .burst_beats  (burst_beats),
        .burst_entry  (split_entry_reg),
        .burst_land   (split_land_reg),
        .burst_total  (split_total_reg),
        .entry_orphan (entry_orphan),
        .drop_valid   (port_drop_valid[1]),
        .drop_ready   (port_drop_ready[1]),
        .drop_entry   (port_drop_entry[1]),
        .drop_beats   (port_drop_beats[1]),
        .drop_total   (port_drop_total[1]),
        .stream_valid (stream_valid & stream_port),
        .stream_abort (stream_abort),
        .stream_ready (stream_ready_1),
        .stream_addr  (stream_addr),
        .stream_beats (stream_beats),
        .stream_tag   (stream_tag),
        .m_axi_arvalid(m_axi_rd1_arvalid),
        .m_axi_arready(m_axi_rd1_arready),
        .m_axi_arid   (m_axi_rd1_arid),
        .m_axi_araddr (m_axi_rd1_araddr),
        .m_axi_arlen  (m_axi_rd1_arlen),
        .m_axi_arsize (m_axi_rd1_arsize),
        .m_axi_arburst(m_axi_rd1_arburst),
        .m_axi_arcache(m_axi_rd1_arcache),
        .m_axi_arprot (m_axi_rd1_arprot),
        .m_axi_rvalid (m_axi_rd1_rvalid),
        .m_axi_rready (m_axi_rd1_rready),
        .m_axi_rid    (m_axi_rd1_rid),
        .m_axi_rdata  (m_axi_rd1_rdata),
        .m_axi_rresp  (m_axi_rd1_rresp),
        .m_axi_rlast  (m_axi_rd1_rlast),
        .land_hold    (l1_hold),
        .land_valid   (l1_valid),
        .land_entry   (l1_entry),
        .land_addr    (l1_addr),
        .land_data    (l1_data),
        .land_resp    (l1_resp),
        .land_beats   (l1_beats),
        .sbeat_valid  (sbeat_valid_1),
        .sbeat_ready  (sbeat_ready_1),
        .sbeat_client (sbeat_client_1),
        .sbeat_tag    (sbeat_tag_1),
        .sbeat_data   (sbeat_data_1),
        .sbeat_resp   (sbeat_resp_1),
        .sbeat_last   (sbeat_last_1)
    );

    // Orphan drops
    //
    // A queued row burst of an orphan entry is dropped at the head of its
    // port's burst queue, and its beats are counted at landing as if they had
    // arrived. Stage drops and port drops take turns when both are waiting,
    // and port 0 goes ahead of port 1. A drop takes one cycle and a burst
    // queue holds four bursts, so port 1 never waits long. Requests dropped
    // in the FIFOs ahead of A0 on fq_drop_* go last, since the stages and
    // burst queues hold only a few orphans per abort.
    reg                    drop_valid_reg;
    reg  [`LG_ENTRY_W-1:0] drop_entry_reg;
    reg  [`LG_BEATS_W-1:0] drop_beats_reg;
    reg  [`LG_BEATS_W-1:0] drop_total_reg;
    reg                    drop_turn_reg;

    wire                   port_drop_any = (port_drop_valid != 2'b00);
    assign stage_drop = stage_drop_any && (!port_drop_any || drop_turn_reg);
    wire port_drop = port_drop_any && !stage_drop;
    wire drop_pick_1 = port_drop && !port_drop_valid[0];

    assign port_drop_ready[0] = port_drop && port_drop_valid[0];
    assign port_drop_ready[1] = drop_pick_1;
    assign fq_drop_ready      = rst_n && !stage_drop_any && !port_drop_any;

    always @(posedge clk) begin
        if (!rst_n) begin
            drop_valid_reg <= 1'b0;
            drop_turn_reg  <= 1'b0;
        end else begin
            drop_valid_reg <= stage_drop_any || port_drop_any || fq_drop_valid;
            if (stage_drop_any && port_drop_any) begin
                drop_turn_reg <= !stage_drop;
            end
        end
    end

    always @(posedge clk) begin
        if (stage_drop) begin
            drop_entry_reg <= stage_drop_entry;
            drop_beats_reg <= stage_drop_beats;
            drop_total_reg <= stage_drop_total;
        end else if (port_drop_any) begin
            drop_entry_reg <= drop_pick_1 ? port_drop_entry[1] : port_drop_entry[0];
            drop_beats_reg <= drop_pick_1 ? port_drop_beats[1] : port_drop_beats[0];
            drop_total_reg <= drop_pick_1 ? port_drop_total[1] : port_drop_total[0];
        end else begin
            drop_entry_reg <= fq_drop_entry;
            drop_beats_reg <= fq_drop_beats;
            drop_total_reg <= fq_drop_beats;
        end
    end

    assign drop_valid = drop_valid_reg;
    assign drop_entry = drop_entry_reg;
    assign drop_beats = drop_beats_reg;
    assign drop_total = drop_total_reg;

    // Stream response merge
    //
    // The ports take turns when both hold a beat. A port whose FIFO fills
    // lowers its own RREADY, so a response is never lost.
    reg                        sr_valid_reg;
    reg  [`LG_SR_CLIENT_W-1:0] sr_client_reg;
    reg  [   `LG_SR_TAG_W-1:0] sr_tag_reg;
    reg  [     `LG_DATA_W-1:0] sr_data_reg;
    reg  [                1:0] sr_resp_reg;
    reg                        sr_last_reg;
    reg                        sr_turn_reg;

    wire                       sr_pick_1 = sbeat_valid_1 && (!sbeat_valid_0 || sr_turn_reg);

    assign sbeat_ready_0 = sbeat_valid_0 && !sr_pick_1;
    assign sbeat_ready_1 = sr_pick_1;

    always @(posedge clk) begin
        if (!rst_n) begin
            sr_valid_reg <= 1'b0;
            sr_turn_reg  <= 1'b0;
        end else begin
            sr_valid_reg <= sbeat_valid_0 || sbeat_valid_1;
            if (sbeat_valid_0 && sbeat_valid_1) begin
                sr_turn_reg <= !sr_turn_reg;
            end
        end
    end

    always @(posedge clk) begin
        sr_client_reg <= sr_pick_1 ? sbeat_client_1 : sbeat_client_0;
        sr_tag_reg    <= sr_pick_1 ? sbeat_tag_1 : sbeat_tag_0;
        sr_data_reg   <= sr_pick_1 ? sbeat_data_1 : sbeat_data_0;
        sr_resp_reg   <= sr_pick_1 ? sbeat_resp_1 : sbeat_resp_0;
        sr_last_reg   <= sr_pick_1 ? sbeat_last_1 : sbeat_last_0;
    end

    assign sr_valid  = sr_valid_reg;
    assign sr_client = sr_client_reg;
    assign sr_tag    = sr_tag_reg;
    assign sr_data   = sr_data_reg;
    assign sr_resp   = sr_resp_reg;
    assign sr_last   = sr_last_reg;

    // Pools are flops with a reset value, so they are ready one cycle after reset
    reg init_done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            init_done_reg <= 1'b0;
        end else begin
            init_done_reg <= 1'b1;
        end
    end

    assign fetch_init_done = init_done_reg;

    // Stream reads held per queue
    //
    // Each client's tags map to the queue of the request, written when the
    // request is taken and read back as its last beat is passed on. A client
    // never reuses a tag while its request is outstanding.
    localparam TAGS = 1 << `LG_SR_TAG_W;
    localparam SCOUNT_W = 8;

    wire [2:0] stream_take = stream_valid & (stream_ready_0 | stream_ready_1);
    wire [`LG_SR_TAG_W-1:0] pick_tag = sr_pick_1 ? sbeat_tag_1 : sbeat_tag_0;
    wire pick_last = (sbeat_valid_0 || sbeat_valid_1) && (sr_pick_1 ? sbeat_last_1 : sbeat_last_0);
    wire [3*`LG_QUEUE_W-1:0] tag_queue;

    genvar c;
    generate
        for (c = 0; c < 3; c = c + 1) begin : g_tag_queue
            lg_ram_1r1w #(
                .WIDTH (`LG_QUEUE_W),
                .DEPTH (TAGS),
                .ADDR_W(`LG_SR_TAG_W),
                .GROUPS(1)
            ) u_tag_queue (
                .clk    (clk),
                .wr_en  (stream_take[c]),
                .wr_mask(1'b1),
                .wr_addr(stream_tag[c*`LG_SR_TAG_W+:`LG_SR_TAG_W]),
                .wr_data(stream_queue[c*`LG_QUEUE_W+:`LG_QUEUE_W]),
                .rd_en  (pick_last),
                .rd_addr(pick_tag),
                .rd_data(tag_queue[c*`LG_QUEUE_W+:`LG_QUEUE_W])
            );
        end
    endgenerate

    wire [`LG_QUEUE_W-1:0] done_queue = (sr_client_reg == `LG_SR_INDEX) ? tag_queue[`LG_QUEUE_W+:`LG_QUEUE_W]
        : (sr_client_reg == `LG_SR_UPDATE) ? tag_queue[2*`LG_QUEUE_W+:`LG_QUEUE_W] : tag_queue[`LG_QUEUE_W-1:0];
    wire stream_done = sr_valid_reg && sr_last_reg;

    wire [`LG_NUM_QUEUES-1:0] stream_busy;

    generate
        for (c = 0; c < `LG_NUM_QUEUES; c = c + 1) begin : g_stream_count
            reg [SCOUNT_W-1:0] count_reg;
            wire [         1:0] count_up = {1'b0, stream_take[0] && (sq_req_queue == c)}
                                           + {1'b0, stream_take[1] && (si_req_queue == c)}
                                           + {1'b0, stream_take[2] && (su_req_queue == c)};
            wire count_down = stream_done && (done_queue == c);

            always @(posedge clk) begin
                if (!rst_n) begin
                    count_reg <= {SCOUNT_W{1'b0}};
                end else begin
                    count_reg <= count_reg + {{(SCOUNT_W - 2) {1'b0}}, count_up}
                                 - {{(SCOUNT_W - 1) {1'b0}}, count_down};
                end
            end

            assign stream_busy[c] = (count_reg != {SCOUNT_W{1'b0}});
        end
    endgenerate

    assign fetch_q_busy = stream_busy;

    /* verilator lint_off UNUSEDSIGNAL */
    // Stream addresses are beat aligned
    wire unused_fetch = (^entry_nofill) ^ (^sq_req_addr[5:0]) ^ (^si_req_addr[5:0]) ^ (^su_req_addr[5:0]);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
