`include "lg_defines.vh"

// Index and weight block store of lg_index. Staged entries and lanes take
// turns to ask for offset, index and weight reads, the responses land in the
// block that was reserved for them, and the issue pipeline reads one index
// and one weight beat per cycle.
module lg_index_blocks #(
    parameter NUM_LANES   = `LG_NUM_LANES,
    parameter NUM_ENTRIES = 16,
    parameter ENTRY_W     = 4,
    parameter NUM_BLOCKS  = 32,
    parameter BLK_W       = 5
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  sr_valid,
    input  wire [           `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [              `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [                `LG_DATA_W-1:0] sr_data,
    input  wire [                           1:0] sr_resp,
    input  wire                                  sr_last,
    output wire                                  si_req_valid,
    input  wire                                  si_req_ready,
    output wire [                `LG_ADDR_W-1:0] si_req_addr,
    output wire [               `LG_BEATS_W-1:0] si_req_beats,
    output wire [              `LG_SR_TAG_W-1:0] si_req_tag,
    output wire [               `LG_QUEUE_W-1:0] si_req_queue,
    input  wire [               NUM_ENTRIES-1:0] ent_req_valid,
    input  wire [NUM_ENTRIES*(`LG_ADDR_W-6)-1:0] ent_req_beat,
    input  wire [             NUM_ENTRIES*2-1:0] ent_req_len,
    input  wire [               NUM_ENTRIES-1:0] ent_req_off,
    input  wire [               NUM_ENTRIES-1:0] ent_req_part,
    input  wire [               NUM_ENTRIES-1:0] ent_req_wgt,
    input  wire [         NUM_ENTRIES*BLK_W-1:0] ent_req_blk,
    input  wire [   NUM_ENTRIES*`LG_QUEUE_W-1:0] ent_req_queue,
    output wire [               NUM_ENTRIES-1:0] ent_req_take,
    input  wire [                 NUM_LANES-1:0] lane_req_valid,
    input  wire [  NUM_LANES*(`LG_ADDR_W-6)-1:0] lane_req_beat,
    input  wire [               NUM_LANES*2-1:0] lane_req_len,
    input  wire [                 NUM_LANES-1:0] lane_req_wgt,
    input  wire [           NUM_LANES*BLK_W-1:0] lane_req_blk,
    input  wire [     NUM_LANES*`LG_QUEUE_W-1:0] lane_queue,
    input  wire [                NUM_BLOCKS-1:0] clear_iblk,
    input  wire [                NUM_BLOCKS-1:0] clear_wblk,
    output wire [                NUM_BLOCKS-1:0] iblk_empty,
    output wire [                NUM_BLOCKS-1:0] iblk_full,
    output wire [              NUM_BLOCKS*4-1:0] iblk_err,
    output wire [              NUM_BLOCKS*8-1:0] iblk_eresp,
    output wire [                NUM_BLOCKS-1:0] wblk_empty,
    output wire [                NUM_BLOCKS-1:0] wblk_full,
    output wire [              NUM_BLOCKS*4-1:0] wblk_err,
    output wire [              NUM_BLOCKS*8-1:0] wblk_eresp,
    output wire                                  off_valid,
    output wire [                   ENTRY_W-1:0] off_entry,
    output wire                                  off_part,
    output wire [                `LG_DATA_W-1:0] off_data,
    output wire [                           1:0] off_resp,
    input  wire                                  rd_en,
    input  wire [                     BLK_W+1:0] rd_iaddr,
    input  wire [                     BLK_W+1:0] rd_waddr,
    output wire [                `LG_DATA_W-1:0] idx_rdata,
    output wire [                `LG_DATA_W-1:0] wgt_rdata
);

    localparam LANES = NUM_LANES;
    localparam RAM_DEPTH = NUM_BLOCKS * 4;
    localparam RAM_ADDR_W = BLK_W + 2;
    localparam BEAT_W = `LG_ADDR_W - 6;
    localparam AGENTS = NUM_ENTRIES + LANES;
    localparam AGENT_W = $clog2(AGENTS);

    // Stream-read tag fields. The kind sits in the top bits. An offset tag
    // carries the half of the pair below it and the staging entry at the
    // bottom, and an index or weight tag carries the block at the bottom.
    localparam TAG_W = `LG_SR_TAG_W;
    localparam TAG_KIND_W = 2;
    localparam TAG_KIND_LSB = TAG_W - TAG_KIND_W;
    localparam TAG_PART_BIT = TAG_KIND_LSB - 1;
    localparam TAG_ENTRY_LSB = 0;
    localparam TAG_ENTRY_W = ENTRY_W;
    localparam TAG_BLK_LSB = 0;
    localparam TAG_BLK_W = BLK_W;

    localparam [TAG_KIND_W-1:0] TAG_OFF = 2'd0;
    localparam [TAG_KIND_W-1:0] TAG_IDX = 2'd1;
    localparam [TAG_KIND_W-1:0] TAG_WGT = 2'd2;

    // Verilog-2005 has no elaboration error, so a layout that overruns the
    // tag instantiates a module that does not exist and stops elaboration
    generate
        if ((TAG_ENTRY_LSB + TAG_ENTRY_W > TAG_PART_BIT) || (TAG_BLK_LSB + TAG_BLK_W > TAG_KIND_LSB)) begin : g_tag_check
            lg_index_blocks_tag_overflow u_tag_overflow ();
        end
    endgenerate

    integer                    b;

    // Block state: empty, pending (neither flag) or full
    reg     [  NUM_BLOCKS-1:0] iempty_reg;
    reg     [  NUM_BLOCKS-1:0] ifull_reg;
    reg     [  NUM_BLOCKS-1:0] wempty_reg;
    reg     [  NUM_BLOCKS-1:0] wfull_reg;
    reg     [NUM_BLOCKS*2-1:0] iwrite_reg;
    reg     [NUM_BLOCKS*2-1:0] wwrite_reg;
    reg     [NUM_BLOCKS*4-1:0] ierr_reg;
    reg     [NUM_BLOCKS*4-1:0] werr_reg;
    reg     [NUM_BLOCKS*8-1:0] iresp_reg;
    reg     [NUM_BLOCKS*8-1:0] wresp_reg;

    // Stream-read responses
    reg                        rsp_valid_reg;
    reg     [`LG_SR_TAG_W-1:0] rsp_tag_reg;
    reg     [  `LG_DATA_W-1:0] rsp_data_reg;
    reg     [             1:0] rsp_resp_reg;
    reg                        rsp_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= sr_valid && (sr_client == `LG_SR_INDEX);
        end
    end

    always @(posedge clk) begin
        if (sr_valid && (sr_client == `LG_SR_INDEX)) begin
            rsp_tag_reg  <= sr_tag;
            rsp_data_reg <= sr_data;
            rsp_resp_reg <= sr_resp;
            rsp_last_reg <= sr_last;
        end
    end

    wire [  TAG_KIND_W-1:0] rsp_kind = rsp_tag_reg[TAG_KIND_LSB+:TAG_KIND_W];
    wire [       BLK_W-1:0] rsp_blk = rsp_tag_reg[TAG_BLK_LSB+:TAG_BLK_W];
    wire                    rsp_off = rsp_valid_reg && (rsp_kind == TAG_OFF);
    wire                    rsp_idx = rsp_valid_reg && (rsp_kind == TAG_IDX);
    wire                    rsp_wgt = rsp_valid_reg && (rsp_kind == TAG_WGT);
    wire [             1:0] rsp_ibeat = iwrite_reg[rsp_blk*2+:2];
    wire [             1:0] rsp_wbeat = wwrite_reg[rsp_blk*2+:2];
    wire [             3:0] rsp_ibeat_mask = 4'd1 << rsp_ibeat;
    wire [             3:0] rsp_wbeat_mask = 4'd1 << rsp_wbeat;
    wire [             7:0] rsp_ibeat_field = 8'd3 << (2 * rsp_ibeat);
    wire [             7:0] rsp_wbeat_field = 8'd3 << (2 * rsp_wbeat);
    wire [             7:0] rsp_resp_field = {6'd0, rsp_resp_reg};

    // Read requests: staged entries and lanes take turns
    wire [      AGENTS-1:0] agent_request = {lane_req_valid, ent_req_valid};
    wire [      AGENTS-1:0] agent_grant;
    /* verilator lint_off UNUSEDSIGNAL */
    // The one-hot grant already names the agent
    wire [     AGENT_W-1:0] agent_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                    agent_any;

    reg                     r1_valid_reg;
    reg  [      BEAT_W-1:0] r1_beat_reg;
    reg  [             1:0] r1_len_reg;
    reg  [`LG_SR_TAG_W-1:0] r1_tag_reg;
    reg  [ `LG_QUEUE_W-1:0] r1_queue_reg;

    wire                    r1_load = !r1_valid_reg || si_req_ready;
    wire                    req_take = r1_load && agent_any;

    lg_rr_arb #(
        .N    (AGENTS),
        .IDX_W(AGENT_W)
    ) u_req_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (agent_request),
        .advance    (req_take),
        .grant      (agent_grant),
        .grant_index(agent_index),
        .grant_valid(agent_any)
    );

    reg [     BEAT_W-1:0] pick_beat;
    reg [            1:0] pick_len;
    reg                   pick_off;
    reg                   pick_part;
    reg                   pick_wgt;
    reg [      BLK_W-1:0] pick_blk;
    reg [`LG_QUEUE_W-1:0] pick_queue;
    reg [    ENTRY_W-1:0] pick_entry;
    always @(*) begin
        pick_beat  = {BEAT_W{1'b0}};
        pick_len   = 2'd0;
        pick_off   = 1'b0;
        pick_part  = 1'b0;
        pick_wgt   = 1'b0;
        pick_blk   = {BLK_W{1'b0}};
        pick_queue = {`LG_QUEUE_W{1'b0}};
        pick_entry = {ENTRY_W{1'b0}};
        for (b = 0; b < NUM_ENTRIES; b = b + 1) begin
            if (agent_grant[b]) begin
                pick_entry = b[ENTRY_W-1:0];
                pick_beat  = ent_req_beat[b*BEAT_W+:BEAT_W];
                pick_len   = ent_req_len[b*2+:2];
                pick_off   = ent_req_off[b];
                pick_part  = ent_req_part[b];
                pick_wgt   = ent_req_wgt[b];
                pick_blk   = ent_req_blk[b*BLK_W+:BLK_W];
                pick_queue = ent_req_queue[b*`LG_QUEUE_W+:`LG_QUEUE_W];
            end
        end
        for (b = 0; b < LANES; b = b + 1) begin
            if (agent_grant[NUM_ENTRIES+b]) begin
                pick_beat  = lane_req_beat[b*BEAT_W+:BEAT_W];
                pick_len   = lane_req_len[b*2+:2];
                pick_wgt   = lane_req_wgt[b];
                pick_blk   = lane_req_blk[b*BLK_W+:BLK_W];
                pick_queue = lane_queue[b*`LG_QUEUE_W+:`LG_QUEUE_W];
            end
        end
    end

    reg [`LG_SR_TAG_W-1:0] pick_tag;
    always @(*) begin
        pick_tag = {`LG_SR_TAG_W{1'b0}};
        if (pick_off) begin
            pick_tag[TAG_KIND_LSB+:TAG_KIND_W]   = TAG_OFF;
            pick_tag[TAG_PART_BIT]               = pick_part;
            pick_tag[TAG_ENTRY_LSB+:TAG_ENTRY_W] = pick_entry;
        end else begin
            pick_tag[TAG_KIND_LSB+:TAG_KIND_W] = pick_wgt ? TAG_WGT : TAG_IDX;
            pick_tag[TAG_BLK_LSB+:TAG_BLK_W]   = pick_blk;
        end
    end

    wire pick_iblk = req_take && !pick_off && !pick_wgt;
    wire pick_wblk = req_take && !pick_off && pick_wgt;

    assign ent_req_take = agent_grant[NUM_ENTRIES-1:0] & {NUM_ENTRIES{req_take}};

    always @(posedge clk) begin
        if (!rst_n) begin
            r1_valid_reg <= 1'b0;
        end else if (r1_load) begin
            r1_valid_reg <= agent_any;
        end
    end

    always @(posedge clk) begin
        if (req_take) begin
            r1_beat_reg  <= pick_beat;
            r1_len_reg   <= pick_len;
            r1_tag_reg   <= pick_tag;
            r1_queue_reg <= pick_queue;
        end
    end

    assign si_req_valid = r1_valid_reg;
    assign si_req_addr  = {r1_beat_reg, 6'd0};
    assign si_req_beats = {{(`LG_BEATS_W - 2) {1'b0}}, r1_len_reg} + 1'b1;
    assign si_req_tag   = r1_tag_reg;
    assign si_req_queue = r1_queue_reg;

    // Block state
    always @(posedge clk) begin
        if (!rst_n) begin
            iempty_reg <= {NUM_BLOCKS{1'b1}};
            ifull_reg  <= {NUM_BLOCKS{1'b0}};
            wempty_reg <= {NUM_BLOCKS{1'b1}};
            wfull_reg  <= {NUM_BLOCKS{1'b0}};
        end else begin
            for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
                if (pick_iblk && (pick_blk == b[BLK_W-1:0])) begin
                    iempty_reg[b] <= 1'b0;
                    ifull_reg[b]  <= 1'b0;
                end else if (clear_iblk[b]) begin
                    iempty_reg[b] <= 1'b1;
                    ifull_reg[b]  <= 1'b0;
                end else if (rsp_idx && rsp_last_reg && (rsp_blk == b[BLK_W-1:0])) begin
                    ifull_reg[b] <= 1'b1;
                end

                if (pick_wblk && (pick_blk == b[BLK_W-1:0])) begin
                    wempty_reg[b] <= 1'b0;
                    wfull_reg[b]  <= 1'b0;
                end else if (clear_wblk[b]) begin
                    wempty_reg[b] <= 1'b1;
                    wfull_reg[b]  <= 1'b0;
                end else if (rsp_wgt && rsp_last_reg && (rsp_blk == b[BLK_W-1:0])) begin
                    wfull_reg[b] <= 1'b1;
                end
            end
        end
    end

    // Beat position and error flags of each block
    always @(posedge clk) begin
        for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
            if (pick_iblk && (pick_blk == b[BLK_W-1:0])) begin
                iwrite_reg[b*2+:2] <= pick_beat[1:0];
                ierr_reg[b*4+:4]   <= 4'd0;
            end else if (rsp_idx && (rsp_blk == b[BLK_W-1:0])) begin
                iwrite_reg[b*2+:2] <= rsp_ibeat + 1'b1;
                if (rsp_resp_reg[1]) begin
                    ierr_reg[b*4+:4] <= ierr_reg[b*4+:4] | rsp_ibeat_mask;
                    iresp_reg[b*8+:8] <= (iresp_reg[b*8+:8] & ~rsp_ibeat_field) | (rsp_resp_field << (2 * rsp_ibeat));
                end
            end

            if (pick_wblk && (pick_blk == b[BLK_W-1:0])) begin
                wwrite_reg[b*2+:2] <= pick_beat[1:0];
                werr_reg[b*4+:4]   <= 4'd0;
            end else if (rsp_wgt && (rsp_blk == b[BLK_W-1:0])) begin
                wwrite_reg[b*2+:2] <= rsp_wbeat + 1'b1;
                if (rsp_resp_reg[1]) begin
                    werr_reg[b*4+:4] <= werr_reg[b*4+:4] | rsp_wbeat_mask;
                    wresp_reg[b*8+:8] <= (wresp_reg[b*8+:8] & ~rsp_wbeat_field) | (rsp_resp_field << (2 * rsp_wbeat));
                end
            end
        end
    end

    // Index and weight beats
    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (RAM_DEPTH),
        .ADDR_W(RAM_ADDR_W),
        .GROUPS(1)
    ) u_idx_ram (
        .clk    (clk),
        .wr_en  (rsp_idx),
        .wr_mask(1'b1),
        .wr_addr({rsp_blk, rsp_ibeat}),
        .wr_data(rsp_data_reg),
        .rd_en  (rd_en),
        .rd_addr(rd_iaddr),
        .rd_data(idx_rdata)
    );

    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (RAM_DEPTH),
        .ADDR_W(RAM_ADDR_W),
        .GROUPS(1)
    ) u_wgt_ram (
        .clk    (clk),
        .wr_en  (rsp_wgt),
        .wr_mask(1'b1),
        .wr_addr({rsp_blk, rsp_wbeat}),
        .wr_data(rsp_data_reg),
        .rd_en  (rd_en),
        .rd_addr(rd_waddr),
        .rd_data(wgt_rdata)
    );

    assign iblk_empty = iempty_reg;
    assign iblk_full  = ifull_reg;
    assign iblk_err   = ierr_reg;
    assign iblk_eresp = iresp_reg;
    assign wblk_empty = wempty_reg;
    assign wblk_full  = wfull_reg;
    assign wblk_err   = werr_reg;
    assign wblk_eresp = wresp_reg;

    assign off_valid  = rsp_off;
    assign off_entry  = rsp_tag_reg[TAG_ENTRY_LSB+:TAG_ENTRY_W];
    assign off_part   = rsp_tag_reg[TAG_PART_BIT];
    assign off_data   = rsp_data_reg;
    assign off_resp   = rsp_resp_reg;

endmodule
