`include "lg_defines.vh"

// Matches write responses to the bursts of lg_output and keeps its counts.
// Each write ID has its own FIFO of bursts in flight, since B responses come
// back in order per ID. A result whose write fails is handed on as a WRITE
// error record, and the pending counts per queue and the next stream bag per
// job are kept here as well.
module lg_output_resp #(
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [          NUM_JOBS-1:0] job_valid,
    input  wire                          result_aw_valid,
    input  wire [             JOB_W-1:0] result_aw_job,
    input  wire [         `LG_BAG_W-1:0] result_aw_bag,
    input  wire                          result_aw_last,
    output wire                          result_room,
    input  wire                          record_aw_valid,
    input  wire [             JOB_W-1:0] record_aw_job,
    input  wire                          record_aw_update,
    output wire                          record_room,
    input  wire                          cmp_aw_valid,
    input  wire [       `LG_QUEUE_W-1:0] cmp_aw_queue,
    output wire                          cmp_room,
    input  wire                          work_valid,
    input  wire [       `LG_QUEUE_W-1:0] work_queue,
    input  wire                          stream_last,
    input  wire [             JOB_W-1:0] stream_job,
    input  wire                          bag_advance,
    input  wire [             JOB_W-1:0] bag_advance_job,
    input  wire                          m_axi_wr_bvalid,
    output wire                          m_axi_wr_bready,
    input  wire [       `LG_WR_ID_W-1:0] m_axi_wr_bid,
    input  wire [                   1:0] m_axi_wr_bresp,
    output wire                          werr_valid,
    input  wire                          werr_ready,
    output wire [             JOB_W-1:0] werr_job,
    output wire [         `LG_BAG_W-1:0] werr_bag,
    output wire [                   1:0] werr_resp,
    output wire                          bag_done_valid,
    output wire [             JOB_W-1:0] bag_done_job,
    output wire                          bag_done_err,
    output wire                          cmp_done_valid,
    output wire [       `LG_QUEUE_W-1:0] cmp_done_queue,
    output wire [                   1:0] cmp_done_resp,
    output wire                          uw_done_valid,
    output wire [                   1:0] uw_done_resp,
    output wire                          ue_done_valid,
    output wire [                   1:0] ue_done_resp,
    output wire [    `LG_NUM_QUEUES-1:0] pend_q_busy,
    output wire [NUM_JOBS*`LG_BAG_W-1:0] next_bag
);

    localparam JOBS = NUM_JOBS;
    localparam QUEUES = `LG_NUM_QUEUES;
    localparam PEND_W = 8;
    localparam RB_W = JOB_W + `LG_BAG_W + 1;
    localparam WE_W = JOB_W + `LG_BAG_W + 2;

    // Bursts in flight per write ID
    wire                   rb_out_valid;
    wire [       RB_W-1:0] rb_out;
    wire [            4:0] rb_count;
    wire                   rb_pop;
    wire                   eb_out_valid;
    wire [        JOB_W:0] eb_out;
    wire [            3:0] eb_count;
    wire                   eb_pop;
    wire                   cb_out_valid;
    wire [`LG_QUEUE_W-1:0] cb_out;
    wire [            3:0] cb_count;
    wire                   cb_pop;
    wire                   we_push;
    wire                   we_in_ready;
    wire [       WE_W-1:0] we_in;
    wire [       WE_W-1:0] we_out;

    // A result takes at most two bursts, so it needs two free entries
    assign result_room = (rb_count <= 5'd14);
    assign record_room = (eb_count < 4'd8);
    assign cmp_room    = (cb_count < 4'd8);

    lg_fifo #(
        .WIDTH (RB_W),
        .DEPTH (16),
        .ADDR_W(4)
    ) u_rb_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(result_aw_valid),
        /* verilator lint_off PINCONNECTEMPTY */
        .s_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .s_data ({result_aw_job, result_aw_bag, result_aw_last}),
        .m_valid(rb_out_valid),
        .m_ready(rb_pop),
        .m_data (rb_out),
        .count  (rb_count)
    );

    // Error records, each marked as a lane's or an UPDATE index's
    lg_fifo #(
        .WIDTH (JOB_W + 1),
        .DEPTH (8),
        .ADDR_W(3)
    ) u_eb_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(record_aw_valid),
        /* verilator lint_off PINCONNECTEMPTY */
        .s_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .s_data ({record_aw_update, record_aw_job}),
        .m_valid(eb_out_valid),
        .m_ready(eb_pop),
        .m_data (eb_out),
        .count  (eb_count)
    );

    lg_fifo #(
        .WIDTH (`LG_QUEUE_W),
        .DEPTH (8),
        .ADDR_W(3)
    ) u_cb_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(cmp_aw_valid),
        /* verilator lint_off PINCONNECTEMPTY */
        .s_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .s_data (cmp_aw_queue),
        .m_valid(cb_out_valid),
        .m_ready(cb_pop),
        .m_data (cb_out),
        .count  (cb_count)
    );

    // Failed results waiting for their error record
    lg_fifo #(
        .WIDTH (WE_W),
        .DEPTH (4),
        .ADDR_W(2)
    ) u_we_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(we_push),
        .s_ready(we_in_ready),
        .s_data (we_in),
        .m_valid(werr_valid),
        .m_ready(werr_ready),
        .m_data (we_out),
        /* verilator lint_off PINCONNECTEMPTY */
        .count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign werr_job  = we_out[WE_W-1-:JOB_W];
    assign werr_bag  = we_out[2+:`LG_BAG_W];
    assign werr_resp = we_out[1:0];

    // B responses. A stream bag_done waiting in its register holds BREADY low
    // for that cycle, so bag_done never has two sources at once.
    reg                  stream_done_reg;
    reg  [    JOB_W-1:0] stream_done_job_reg;
    reg                  result_err_reg;
    reg  [          1:0] result_resp_reg;

    wire                 b_take = m_axi_wr_bvalid && m_axi_wr_bready;
    wire                 b_bad = (m_axi_wr_bresp != `LG_AXI_RESP_OKAY);
    wire                 b_result = b_take && (m_axi_wr_bid == `LG_WID_RESULT) && rb_out_valid;
    wire                 b_any_record = b_take && (m_axi_wr_bid == `LG_WID_ERROR) && eb_out_valid;
    wire                 b_record = b_any_record && !eb_out[JOB_W];
    wire                 b_update_record = b_any_record && eb_out[JOB_W];
    wire                 b_cmp = b_take && (m_axi_wr_bid == `LG_WID_COMPLETION) && cb_out_valid;
    wire                 b_update = b_take && (m_axi_wr_bid == `LG_WID_UPDATE);
    wire [    JOB_W-1:0] rb_job = rb_out[RB_W-1-:JOB_W];
    wire [`LG_BAG_W-1:0] rb_bag = rb_out[1+:`LG_BAG_W];
    wire                 rb_last = rb_out[0];
    wire                 result_failed = result_err_reg || b_bad;
    wire                 result_ok_done = b_result && rb_last && !result_failed;
    wire                 result_bad_done = b_result && rb_last && result_failed;

    assign m_axi_wr_bready = !stream_done_reg && we_in_ready;
    assign rb_pop          = b_result;
    assign eb_pop          = b_any_record;
    assign cb_pop          = b_cmp;
    assign we_push         = result_bad_done;
    assign we_in           = {rb_job, rb_bag, result_err_reg ? result_resp_reg : m_axi_wr_bresp};

    // First failure of a split result
    always @(posedge clk) begin
        if (!rst_n) begin
            result_err_reg  <= 1'b0;
            result_resp_reg <= 2'b00;
        end else if (b_result) begin
            if (rb_last) begin
                result_err_reg <= 1'b0;
            end else if (b_bad && !result_err_reg) begin
                result_err_reg  <= 1'b1;
                result_resp_reg <= m_axi_wr_bresp;
            end
        end
    end

    reg                   bag_done_valid_reg;
    reg [      JOB_W-1:0] bag_done_job_reg;
    reg                   bag_done_err_reg;
    reg                   cmp_done_valid_reg;
    reg [`LG_QUEUE_W-1:0] cmp_done_queue_reg;
    reg [            1:0] cmp_done_resp_reg;
    reg                   uw_done_valid_reg;
    reg [            1:0] uw_done_resp_reg;
    reg                   ue_done_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stream_done_reg    <= 1'b0;
            bag_done_valid_reg <= 1'b0;
            bag_done_err_reg   <= 1'b0;
            cmp_done_valid_reg <= 1'b0;
            uw_done_valid_reg  <= 1'b0;
            ue_done_valid_reg  <= 1'b0;
        end else begin
            stream_done_reg    <= stream_last;
            bag_done_valid_reg <= result_ok_done || b_record || stream_done_reg;
            bag_done_err_reg   <= b_record;
            cmp_done_valid_reg <= b_cmp;
            uw_done_valid_reg  <= b_update;
            ue_done_valid_reg  <= b_update_record;
        end
    end

    always @(posedge clk) begin
        if (stream_last) begin
            stream_done_job_reg <= stream_job;
        end
        if (result_ok_done) begin
            bag_done_job_reg <= rb_job;
        end else if (b_record) begin
            bag_done_job_reg <= eb_out[JOB_W-1:0];
        end else begin
            bag_done_job_reg <= stream_done_job_reg;
        end
        cmp_done_queue_reg <= cb_out;
        cmp_done_resp_reg  <= m_axi_wr_bresp;
        uw_done_resp_reg   <= m_axi_wr_bresp;
    end

    assign bag_done_valid = bag_done_valid_reg;
    assign bag_done_job   = bag_done_job_reg;
    assign bag_done_err   = bag_done_err_reg;
    assign cmp_done_valid = cmp_done_valid_reg;
    assign cmp_done_queue = cmp_done_queue_reg;
    assign cmp_done_resp  = cmp_done_resp_reg;
    assign uw_done_valid  = uw_done_valid_reg;
    assign uw_done_resp   = uw_done_resp_reg;
    assign ue_done_valid  = ue_done_valid_reg;
    assign ue_done_resp   = uw_done_resp_reg;

    // Work per queue between its start and its last response
    reg [PEND_W-1:0] pend_reg[0:QUEUES-1];
    reg [QUEUES-1:0] pend_busy;

    // A result AW and a completion record can be taken in one cycle
    wire [`LG_QUEUE_W-1:0] result_aw_queue = result_aw_job[JOB_W-1:1];
    wire dec_b = (b_result && !result_bad_done) || b_record || b_cmp;
    wire [`LG_QUEUE_W-1:0] dec_b_queue = b_result ? rb_job[JOB_W-1:1] :
                                         b_record ? eb_out[JOB_W-1:1] : cb_out;
    wire [`LG_QUEUE_W-1:0] dec_stream_queue = stream_job[JOB_W-1:1];

    always @(posedge clk) begin : p_pending
        integer q;

        if (!rst_n) begin
            for (q = 0; q < QUEUES; q = q + 1) begin
                pend_reg[q] <= {PEND_W{1'b0}};
            end
        end else begin
            for (q = 0; q < QUEUES; q = q + 1) begin
                pend_reg[q] <= pend_reg[q] +
                               {{(PEND_W - 1) {1'b0}}, result_aw_valid && (result_aw_queue == q[`LG_QUEUE_W-1:0])} +
                               {{(PEND_W - 1) {1'b0}}, cmp_aw_valid && (cmp_aw_queue == q[`LG_QUEUE_W-1:0])} +
                               {{(PEND_W - 1) {1'b0}}, work_valid && (work_queue == q[`LG_QUEUE_W-1:0])} -
                               {{(PEND_W - 1) {1'b0}}, dec_b && (dec_b_queue == q[`LG_QUEUE_W-1:0])} -
                               {{(PEND_W - 1) {1'b0}}, stream_last && (dec_stream_queue == q[`LG_QUEUE_W-1:0])};
            end
        end
    end

    always @(*) begin : p_pend_busy
        integer q;

        for (q = 0; q < QUEUES; q = q + 1) begin
            pend_busy[q] = (pend_reg[q] != {PEND_W{1'b0}});
        end
    end

    assign pend_q_busy = pend_busy;

    // Next bag of each job for stream order
    reg [     `LG_BAG_W-1:0] next_bag_reg  [0:JOBS-1];
    reg [JOBS*`LG_BAG_W-1:0] next_bag_flat;

    always @(posedge clk) begin : p_next_bag
        integer j;

        if (!rst_n) begin
            for (j = 0; j < JOBS; j = j + 1) begin
                next_bag_reg[j] <= {`LG_BAG_W{1'b0}};
            end
        end else begin
            for (j = 0; j < JOBS; j = j + 1) begin
                if (!job_valid[j]) begin
                    next_bag_reg[j] <= {`LG_BAG_W{1'b0}};
                end else if (bag_advance && (bag_advance_job == j[JOB_W-1:0])) begin
                    next_bag_reg[j] <= next_bag_reg[j] + 1'b1;
                end
            end
        end
    end

    always @(*) begin : p_next_bag_flat
        integer j;

        for (j = 0; j < JOBS; j = j + 1) begin
            next_bag_flat[j*`LG_BAG_W+:`LG_BAG_W] = next_bag_reg[j];
        end
    end

    assign next_bag = next_bag_flat;

endmodule
