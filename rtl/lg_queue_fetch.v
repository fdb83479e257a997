`include "lg_defines.vh"

// Submission ring heads and the descriptor prefetch. Each queue that is
// running and has work gets its next descriptor read ahead into a buffer of
// one descriptor per queue, held in two small RAMs (one per beat). The head
// moves when admission consumes the buffered descriptor, so a failed read
// leaves the head on the descriptor that failed and a resume reads it again.
module lg_queue_fetch #(
    parameter DESC_W = `LG_JD_EPS + 32
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the submission ring fields are used here
    input  wire [`LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LG_NUM_QUEUES-1:0] q_sq_reset,
    input  wire [           `LG_NUM_QUEUES-1:0] fetch_en,
    input  wire [           `LG_NUM_QUEUES-1:0] keep_en,
    input  wire                                 consume_valid,
    input  wire [              `LG_QUEUE_W-1:0] consume_queue,
    input  wire                                 rd_en,
    input  wire [              `LG_QUEUE_W-1:0] rd_queue,
    output wire [                   DESC_W-1:0] rd_desc,
    output wire [           `LG_NUM_QUEUES-1:0] desc_valid,
    output wire [           `LG_NUM_QUEUES-1:0] desc_fence,
    output reg  [           `LG_NUM_QUEUES-1:0] desc_err,
    output wire [        `LG_NUM_QUEUES*16-1:0] sq_head,
    output wire                                 sq_req_valid,
    input  wire                                 sq_req_ready,
    output wire [               `LG_ADDR_W-1:0] sq_req_addr,
    output wire [              `LG_BEATS_W-1:0] sq_req_beats,
    output wire [             `LG_SR_TAG_W-1:0] sq_req_tag,
    input  wire                                 sr_valid,
    input  wire [          `LG_SR_CLIENT_W-1:0] sr_client,
    input  wire [             `LG_SR_TAG_W-1:0] sr_tag,
    input  wire [               `LG_DATA_W-1:0] sr_data,
    input  wire [                          1:0] sr_resp,
    input  wire                                 sr_last
);

    localparam NQ = `LG_NUM_QUEUES;
    localparam HIGH_W = DESC_W - `LG_DATA_W;

    localparam [1:0] ISSUE_IDLE = 2'd0;
    localparam [1:0] ISSUE_ADD = 2'd1;
    localparam [1:0] ISSUE_REQ = 2'd2;

    reg  [         NQ-1:0] buf_valid_reg;
    reg  [         NQ-1:0] pending_reg;
    reg  [         NQ-1:0] stale_reg;
    reg  [         NQ-1:0] second_reg;
    reg  [         NQ-1:0] beat_err_reg;
    reg  [         NQ-1:0] fence_reg;
    reg  [           15:0] head_reg         [0:NQ-1];

    reg  [            1:0] issue_state_reg;
    reg  [`LG_QUEUE_W-1:0] issue_queue_reg;
    reg  [ `LG_ADDR_W-1:0] issue_base_reg;
    reg  [           22:0] issue_offset_reg;
    reg  [ `LG_ADDR_W-1:0] issue_addr_reg;

    wire [         NQ-1:0] need;
    wire [         NQ-1:0] need_grant;
    wire [`LG_QUEUE_W-1:0] need_index;
    wire                   need_any;

    // Ring fields
    wire [           15:0] tail             [0:NQ-1];
    wire [           15:0] index_mask       [0:NQ-1];
    wire [ `LG_ADDR_W-1:0] ring_base        [0:NQ-1];

    genvar q;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_ring
            wire [4:0] log2 = q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_LOG2+:5];
            assign tail[q] = q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_TAIL+:16];
            assign ring_base[q] = q_cfg[q*`LG_QCFG_W+`LG_QCFG_SQ_BASE+:`LG_ADDR_W];
            assign index_mask[q] = ~(16'hFFFF << log2);
            assign need[q]       = fetch_en[q] && (tail[q] != head_reg[q]) && !buf_valid_reg[q]
                                   && !pending_reg[q] && !q_sq_reset[q] && !desc_err[q];
            assign sq_head[q*16+:16] = head_reg[q];
        end
    endgenerate

    assign desc_valid = buf_valid_reg;
    assign desc_fence = fence_reg;

    // Request issue
    wire issue_start = (issue_state_reg == ISSUE_IDLE) && need_any;
    wire issue_take = sq_req_valid && sq_req_ready;

    // A request whose queue has stopped is withdrawn, because lg_fetch may
    // hold it for a long time and an abort must not finish with a read of
    // the queue still to start. Its pending bit is cleared, so the read is
    // asked for again when the queue runs.
    wire issue_drop = (issue_state_reg != ISSUE_IDLE) && !fetch_en[issue_queue_reg] && !issue_take;

    lg_rr_arb #(
        .N    (NQ),
        .IDX_W(`LG_QUEUE_W)
    ) u_need_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (need),
        .advance    (issue_start),
        .grant      (need_grant),
        .grant_index(need_index),
        .grant_valid(need_any)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            issue_state_reg <= ISSUE_IDLE;
        end else begin
            case (issue_state_reg)
                ISSUE_IDLE: begin
                    if (need_any) begin
                        issue_state_reg <= ISSUE_ADD;
                    end
                end
                ISSUE_ADD: begin
                    issue_state_reg <= issue_drop ? ISSUE_IDLE : ISSUE_REQ;
                end
                default: begin
                    if (issue_take || issue_drop) begin
                        issue_state_reg <= ISSUE_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (issue_start) begin
            issue_queue_reg  <= need_index;
            issue_base_reg   <= ring_base[need_index];
            issue_offset_reg <= {head_reg[need_index] & index_mask[need_index], 7'd0};
        end
        if (issue_state_reg == ISSUE_ADD) begin
            issue_addr_reg <= issue_base_reg + {{(`LG_ADDR_W - 23) {1'b0}}, issue_offset_reg};
        end
    end

    assign sq_req_valid = (issue_state_reg == ISSUE_REQ);
    assign sq_req_addr  = issue_addr_reg;
    assign sq_req_beats = `LG_BEATS_W'd2;
    assign sq_req_tag   = {{(`LG_SR_TAG_W - `LG_QUEUE_W) {1'b0}}, issue_queue_reg};

    // Response beats
    wire beat_valid = sr_valid && (sr_client == `LG_SR_QUEUE);
    wire [`LG_QUEUE_W-1:0] beat_queue = sr_tag[`LG_QUEUE_W-1:0];
    wire beat_err = (sr_resp != `LG_AXI_RESP_OKAY) && (sr_resp != `LG_AXI_RESP_EXOKAY);
    wire beat_second = second_reg[beat_queue];

    integer i;

    always @(posedge clk) begin
        if (!rst_n) begin
            buf_valid_reg <= {NQ{1'b0}};
            pending_reg   <= {NQ{1'b0}};
            stale_reg     <= {NQ{1'b0}};
            second_reg    <= {NQ{1'b0}};
            beat_err_reg  <= {NQ{1'b0}};
            desc_err      <= {NQ{1'b0}};
            for (i = 0; i < NQ; i = i + 1) begin
                head_reg[i] <= 16'd0;
            end
        end else begin
            desc_err <= {NQ{1'b0}};

            for (i = 0; i < NQ; i = i + 1) begin
                // Issue and consume
                if (issue_start && (need_index == i[`LG_QUEUE_W-1:0])) begin
                    pending_reg[i] <= 1'b1;
                end
                if (consume_valid && (consume_queue == i[`LG_QUEUE_W-1:0])) begin
                    buf_valid_reg[i] <= 1'b0;
                    head_reg[i]      <= head_reg[i] + 16'd1;
                end

                // A ring reset or a stop drops the buffer, and a read still in
                // flight is marked stale so that its data is thrown away.
                if (q_sq_reset[i] || !keep_en[i]) begin
                    buf_valid_reg[i] <= 1'b0;
                    if (pending_reg[i]) begin
                        stale_reg[i] <= 1'b1;
                    end
                end
                if (q_sq_reset[i]) begin
                    head_reg[i] <= 16'd0;
                end
                if (issue_drop && (issue_queue_reg == i[`LG_QUEUE_W-1:0])) begin
                    pending_reg[i] <= 1'b0;
                    stale_reg[i]   <= 1'b0;
                end

                // Response
                if (beat_valid && (beat_queue == i[`LG_QUEUE_W-1:0]) && pending_reg[i]) begin
                    if (sr_last) begin
                        pending_reg[i]  <= 1'b0;
                        stale_reg[i]    <= 1'b0;
                        second_reg[i]   <= 1'b0;
                        beat_err_reg[i] <= 1'b0;
                        if (!stale_reg[i] && !q_sq_reset[i] && keep_en[i]) begin
                            if (beat_err || beat_err_reg[i]) begin
                                desc_err[i] <= 1'b1;
                            end else begin
                                buf_valid_reg[i] <= 1'b1;
                            end
                        end
                    end else begin
                        second_reg[i] <= 1'b1;
                        if (beat_err) begin
                            beat_err_reg[i] <= 1'b1;
                        end
                    end
                end
            end
        end
    end

    // FENCE flag kept in flops for the admission check
    always @(posedge clk) begin
        if (beat_valid && !beat_second) begin
            fence_reg[beat_queue] <= sr_data[`LG_JD_F_FENCE];
        end
    end

    // Descriptor buffer
    wire [`LG_DATA_W-1:0] low_desc;
    wire [    HIGH_W-1:0] high_desc;

    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (NQ),
        .ADDR_W(`LG_QUEUE_W),
        .GROUPS(1)
    ) u_low_ram (
        .clk    (clk),
        .wr_en  (beat_valid && !beat_second),
        .wr_mask(1'b1),
        .wr_addr(beat_queue),
        .wr_data(sr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_queue),
        .rd_data(low_desc)
    );

    lg_ram_1r1w #(
        .WIDTH (HIGH_W),
        .DEPTH (NQ),
        .ADDR_W(`LG_QUEUE_W),
        .GROUPS(1)
    ) u_high_ram (
        .clk    (clk),
        .wr_en  (beat_valid && beat_second),
        .wr_mask(1'b1),
        .wr_addr(beat_queue),
        .wr_data(sr_data[HIGH_W-1:0]),
        .rd_en  (rd_en),
        .rd_addr(rd_queue),
        .rd_data(high_desc)
    );

    assign rd_desc = {high_desc, low_desc};

    wire unused_bits = |{need_grant, sr_tag[`LG_SR_TAG_W-1:`LG_QUEUE_W]};

endmodule
