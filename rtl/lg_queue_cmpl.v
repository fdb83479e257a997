`include "lg_defines.vh"

// Completion records. Finished jobs and rejected descriptors take turns
// round robin into a two-stage pipeline that numbers the record in its
// queue's ring and forms its address. Records of aborting queues go ahead
// of all others, with a round robin of their own, so an abort never waits
// for a round of other queues' records. Write responses return in request
// order, so a FIFO of the records in flight tells which queue and job slot
// each one closes.
module lg_queue_cmpl (
    input  wire                                 clk,
    input  wire                                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the completion ring fields are used here
    input  wire [`LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LG_NUM_QUEUES-1:0] q_cq_reset,
    input  wire [           `LG_NUM_QUEUES-1:0] q_aborting,
    input  wire                                 reserve_valid,
    input  wire [              `LG_QUEUE_W-1:0] reserve_queue,
    output wire [           `LG_NUM_QUEUES-1:0] cq_room,
    output wire [           `LG_NUM_QUEUES-1:0] cq_settled,
    output wire [        `LG_NUM_QUEUES*16-1:0] cq_tail,
    input  wire [             `LG_NUM_JOBS-1:0] job_valid,
    input  wire                                 wr_valid,
    input  wire [                `LG_JOB_W-1:0] wr_job,
    input  wire [                         31:0] wr_tag,
    input  wire [                `LG_GEN_W-1:0] wr_gen,
    input  wire [              `LG_TABLE_W-1:0] wr_table,
    input  wire                                 wr_gen_slot,
    input  wire [             `LG_NUM_JOBS-1:0] rec_want,
    input  wire [           `LG_NUM_JOBS*8-1:0] rec_status,
    input  wire [          `LG_NUM_JOBS*32-1:0] rec_bags,
    input  wire [          `LG_NUM_JOBS*32-1:0] rec_err_bags,
    output wire                                 rec_take_valid,
    output wire [                `LG_JOB_W-1:0] rec_take_job,
    input  wire                                 rej_valid,
    output wire                                 rej_ready,
    input  wire [              `LG_QUEUE_W-1:0] rej_queue,
    input  wire [                         31:0] rej_tag,
    input  wire [                          7:0] rej_cause,
    input  wire [                          7:0] rej_table,
    input  wire                                 rel_req_valid,
    output wire                                 rel_req_ready,
    input  wire [              `LG_TABLE_W-1:0] rel_req_table,
    input  wire                                 rel_req_slot,
    output reg                                  rel_valid,
    output reg  [              `LG_TABLE_W-1:0] rel_table,
    output reg                                  rel_slot,
    output wire                                 free_valid,
    output wire [                `LG_JOB_W-1:0] free_job,
    output reg  [           `LG_NUM_QUEUES-1:0] comp_pulse,
    output reg  [           `LG_NUM_QUEUES-1:0] write_err,
    output wire                                 cmp_valid,
    input  wire                                 cmp_ready,
    output wire [              `LG_QUEUE_W-1:0] cmp_queue,
    output wire [               `LG_ADDR_W-1:0] cmp_addr,
    output wire [                 `LG_CR_W-1:0] cmp_data,
    input  wire                                 cmp_done_valid,
    input  wire [              `LG_QUEUE_W-1:0] cmp_done_queue,
    input  wire [                          1:0] cmp_done_resp
);

    localparam NQ = `LG_NUM_QUEUES;
    localparam NJ = `LG_NUM_JOBS;
    localparam NSRC = NJ + 1;
    localparam SRC_W = `LG_JOB_W + 1;
    localparam DEPTH = 32;
    localparam DEPTH_W = 5;
    localparam RESERVE_W = 6;

    // Per-queue ring counters
    reg  [          15:0] issue_reg   [0:NQ-1];
    reg  [          15:0] tail_reg    [0:NQ-1];
    reg  [ RESERVE_W-1:0] reserved_reg[0:NQ-1];

    wire [          15:0] index_mask  [0:NQ-1];
    wire [`LG_ADDR_W-1:0] ring_base   [0:NQ-1];

    genvar q;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_ring
            wire [ 4:0] log2 = q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_LOG2+:5];
            wire [16:0] size = 17'd1 << log2;
            wire [15:0] head = q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_HEAD+:16];
            wire [15:0] used = tail_reg[q] - head;
            wire [16:0] claimed = {1'b0, used} + {{(17 - RESERVE_W) {1'b0}}, reserved_reg[q]};

            assign index_mask[q]     = ~(16'hFFFF << log2);
            assign ring_base[q]      = q_cfg[q*`LG_QCFG_W+`LG_QCFG_CQ_BASE+:`LG_ADDR_W];
            assign cq_room[q]        = (claimed < size) && (reserved_reg[q] != {RESERVE_W{1'b1}});
            assign cq_settled[q]     = (reserved_reg[q] == {RESERVE_W{1'b0}});
            assign cq_tail[q*16+:16] = tail_reg[q];
        end
    endgenerate

    // Source selection, aborting queues first
    reg  [DEPTH_W:0] outstanding_reg;
    reg              stage_valid_reg;
    reg              out_valid_reg;

    wire [ NSRC-1:0] source_request = {rej_valid, rec_want};
    wire [ NSRC-1:0] source_urgent;
    wire [ NSRC-1:0] normal_grant;
    wire [SRC_W-1:0] normal_index;
    wire             source_any;
    wire [ NSRC-1:0] urgent_grant;
    wire [SRC_W-1:0] urgent_index;
    wire             urgent_any;

    genvar s;

    generate
        for (s = 0; s < NJ; s = s + 1) begin : g_urgent
            assign source_urgent[s] = rec_want[s] && q_aborting[s/2];
        end
    endgenerate

    assign source_urgent[NJ] = rej_valid && q_aborting[rej_queue];

    wire out_load = stage_valid_reg && (!out_valid_reg || cmp_ready);
    wire stage_free = !stage_valid_reg || out_load;
    wire select = source_any && stage_free && (outstanding_reg != DEPTH[DEPTH_W:0]);

    lg_rr_arb #(
        .N    (NSRC),
        .IDX_W(SRC_W)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (source_request),
        .advance    (select && !urgent_any),
        .grant      (normal_grant),
        .grant_index(normal_index),
        .grant_valid(source_any)
    );

    lg_rr_arb #(
        .N    (NSRC),
        .IDX_W(SRC_W)
    ) u_urgent_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (source_urgent),
        .advance    (select && urgent_any),
        .grant      (urgent_grant),
        .grant_index(urgent_index),
        .grant_valid(urgent_any)
    );

    wire [      SRC_W-1:0] source_index = urgent_any ? urgent_index : normal_index;
    wire                   select_reject = source_index[SRC_W-1];
    wire [  `LG_JOB_W-1:0] select_job = source_index[`LG_JOB_W-1:0];
    wire [`LG_QUEUE_W-1:0] select_queue = select_reject ? rej_queue : select_job[`LG_JOB_W-1:1];

    assign rec_take_valid = select && !select_reject;
    assign rec_take_job   = select_job;
    assign rej_ready      = select && select_reject;

    // Job fields, read for the record taken and for the response's release
    localparam FIELD_W = 32 + `LG_GEN_W + `LG_TABLE_W + 1;

    wire    [  FIELD_W-1:0] select_fields;
    wire    [  FIELD_W-1:0] done_fields;
    wire                    done_release;
    wire    [`LG_JOB_W-1:0] done_job;

    integer                 i;

    lg_job_ctx #(
        .WIDTH(FIELD_W),
        .READS(2)
    ) u_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (wr_valid),
        .wr_job   (wr_job),
        .wr_data  ({wr_tag, wr_gen, wr_table, wr_gen_slot}),
        .rd_valid ({done_release, rec_take_valid}),
        .rd_job   ({done_job, select_job}),
        .rd_data  ({done_fields, select_fields})
    );

    // Record contents
    wire [           31:0] select_tag = select_fields[FIELD_W-1-:32];
    wire [  `LG_GEN_W-1:0] select_gen = select_fields[`LG_TABLE_W+1+:`LG_GEN_W];
    wire [`LG_TABLE_W-1:0] select_table = select_fields[1+:`LG_TABLE_W];
    wire                   select_slot = select_fields[0];
    reg  [   `LG_CR_W-1:0] record;

    always @(*) begin
        record                  = {`LG_CR_W{1'b0}};
        record[`LG_CR_QUEUE+:8] = {{(8 - `LG_QUEUE_W) {1'b0}}, select_queue};
        if (select_reject) begin
            record[`LG_CR_TAG+:32]   = rej_tag;
            record[`LG_CR_STATUS+:8] = `LG_CS_REJECTED;
            record[`LG_CR_REJECT+:8] = rej_cause;
            record[`LG_CR_TABLE+:8]  = rej_table;
        end else begin
            record[`LG_CR_TAG+:32]        = select_tag;
            record[`LG_CR_STATUS+:8]      = rec_status[select_job*8+:8];
            record[`LG_CR_TABLE+:8]       = {{(8 - `LG_TABLE_W) {1'b0}}, select_table};
            record[`LG_CR_GEN+:`LG_GEN_W] = select_gen;
            record[`LG_CR_GEN_SLOT]       = select_slot;
            record[`LG_CR_BAGS+:32]       = rec_bags[select_job*32+:32];
            record[`LG_CR_ERR_BAGS+:32]   = rec_err_bags[select_job*32+:32];
        end
    end

    // Stage one: ring slot
    reg                   stage_reject_reg;
    reg [  `LG_JOB_W-1:0] stage_job_reg;
    reg [`LG_QUEUE_W-1:0] stage_queue_reg;
    reg [   `LG_CR_W-1:0] stage_record_reg;
    reg [ `LG_ADDR_W-1:0] stage_base_reg;
    reg [           15:0] stage_index_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stage_valid_reg <= 1'b0;
        end else if (select) begin
            stage_valid_reg <= 1'b1;
        end else if (out_load) begin
            stage_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (select) begin
            stage_reject_reg <= select_reject;
            stage_job_reg    <= select_job;
            stage_queue_reg  <= select_queue;
            stage_record_reg <= record;
            stage_base_reg   <= ring_base[select_queue];
            stage_index_reg  <= issue_reg[select_queue] & index_mask[select_queue];
        end
    end

    // Stage two: address
    reg                   out_reject_reg;
    reg [  `LG_JOB_W-1:0] out_job_reg;
    reg [`LG_QUEUE_W-1:0] out_queue_reg;
    reg [   `LG_CR_W-1:0] out_record_reg;
    reg [ `LG_ADDR_W-1:0] out_addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else if (out_load) begin
            out_valid_reg <= 1'b1;
        end else if (cmp_ready) begin
            out_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (out_load) begin
            out_reject_reg <= stage_reject_reg;
            out_job_reg    <= stage_job_reg;
            out_queue_reg  <= stage_queue_reg;
            out_record_reg <= stage_record_reg;
            out_addr_reg   <= stage_base_reg + {{(`LG_ADDR_W - 21) {1'b0}}, stage_index_reg, 5'd0};
        end
    end

    assign cmp_valid = out_valid_reg;
    assign cmp_queue = out_queue_reg;
    assign cmp_addr  = out_addr_reg;
    assign cmp_data  = out_record_reg;

    // Records awaiting their write response
    wire             sent = out_valid_reg && cmp_ready;
    wire             pending_ready;
    wire             pending_valid;
    wire [SRC_W-1:0] pending_head;
    wire [DEPTH_W:0] pending_count;

    lg_fifo #(
        .WIDTH (SRC_W),
        .DEPTH (DEPTH),
        .ADDR_W(DEPTH_W)
    ) u_pending (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(sent),
        .s_ready(pending_ready),
        .s_data ({out_reject_reg, out_reject_reg ? {1'b0, out_queue_reg} : out_job_reg}),
        .m_valid(pending_valid),
        .m_ready(cmp_done_valid),
        .m_data (pending_head),
        .count  (pending_count)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= {(DEPTH_W + 1) {1'b0}};
        end else if (select && !cmp_done_valid) begin
            outstanding_reg <= outstanding_reg + 1'b1;
        end else if (cmp_done_valid && !select) begin
            outstanding_reg <= outstanding_reg - 1'b1;
        end
    end

    // Write response
    wire done_reject = pending_head[SRC_W-1];
    assign done_job = pending_head[`LG_JOB_W-1:0];
    wire [`LG_QUEUE_W-1:0] done_queue = done_reject ? done_job[`LG_QUEUE_W-1:0] : done_job[`LG_JOB_W-1:1];
    wire done_ok = !cmp_done_resp[1];
    assign done_release  = cmp_done_valid && !done_reject;

    assign free_valid    = done_release;
    assign free_job      = done_job;
    assign rel_req_ready = !done_release;

    // Reference count release, the response path first
    always @(posedge clk) begin
        if (!rst_n) begin
            rel_valid <= 1'b0;
        end else begin
            rel_valid <= done_release || rel_req_valid;
        end
    end

    always @(posedge clk) begin
        if (done_release) begin
            rel_table <= done_fields[1+:`LG_TABLE_W];
            rel_slot  <= done_fields[0];
        end else begin
            rel_table <= rel_req_table;
            rel_slot  <= rel_req_slot;
        end
    end

    // Ring counters

    always @(posedge clk) begin
        if (!rst_n) begin
            comp_pulse <= {NQ{1'b0}};
            write_err  <= {NQ{1'b0}};
            for (i = 0; i < NQ; i = i + 1) begin
                issue_reg[i]    <= 16'd0;
                tail_reg[i]     <= 16'd0;
                reserved_reg[i] <= {RESERVE_W{1'b0}};
            end
        end else begin
            comp_pulse <= {NQ{1'b0}};
            write_err  <= {NQ{1'b0}};
            for (i = 0; i < NQ; i = i + 1) begin
                if (select && (select_queue == i[`LG_QUEUE_W-1:0])) begin
                    issue_reg[i] <= issue_reg[i] + 16'd1;
                end

                // The tail moves past a record whose write failed as well, so
                // that the records issued behind it keep their ring slots.
                if (cmp_done_valid && (done_queue == i[`LG_QUEUE_W-1:0])) begin
                    tail_reg[i] <= tail_reg[i] + 16'd1;
                    if (done_ok) begin
                        comp_pulse[i] <= 1'b1;
                    end else begin
                        write_err[i] <= 1'b1;
                    end
                end

                if (q_cq_reset[i]) begin
                    issue_reg[i] <= 16'd0;
                    tail_reg[i]  <= 16'd0;
                end

                case ({
                    reserve_valid && (reserve_queue == i[`LG_QUEUE_W-1:0]),
                    cmp_done_valid && (done_queue == i[`LG_QUEUE_W-1:0])
                })
                    2'b10:   reserved_reg[i] <= reserved_reg[i] + 1'b1;
                    2'b01:   reserved_reg[i] <= reserved_reg[i] - 1'b1;
                    default: reserved_reg[i] <= reserved_reg[i];
                endcase
            end
        end
    end

    wire unused_bits = |{normal_grant, urgent_grant, cmp_done_resp[0], pending_ready, pending_valid, pending_count, cmp_done_queue,
                         done_fields[FIELD_W-1:`LG_TABLE_W+1]};

endmodule
