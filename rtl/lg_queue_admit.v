`include "lg_defines.vh"

// Job admission, one descriptor at a time, round robin over the queues that
// may admit. The descriptor fields are checked before the table is asked for,
// so a job rejected on its own fields never raises a reference count. The
// table checks follow, and an UPDATE on a format without write support gives
// its count back before the rejection record is queued.
module lg_queue_admit #(
    parameter DESC_W = `LG_JD_EPS + 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`LG_NUM_QUEUES-1:0] q_running,
    input  wire                      init_done,
    input  wire                      upd_present,
    input  wire [`LG_NUM_QUEUES-1:0] desc_valid,
    input  wire [`LG_NUM_QUEUES-1:0] desc_fence,
    input  wire [`LG_NUM_QUEUES-1:0] cq_room,
    input  wire [`LG_NUM_QUEUES-1:0] cq_settled,
    input  wire [  `LG_NUM_JOBS-1:0] job_valid,
    output wire                      rd_en,
    output wire [   `LG_QUEUE_W-1:0] rd_queue,
    input  wire [        DESC_W-1:0] rd_desc,
    output wire                      consume_valid,
    output wire [   `LG_QUEUE_W-1:0] consume_queue,
    output wire                      busy,
    output wire [   `LG_QUEUE_W-1:0] busy_queue,
    output wire                      adm_valid,
    output wire [   `LG_TABLE_W-1:0] adm_table,
    input  wire                      adm_slot,
    input  wire                      adm_defined,
    input  wire [      `LG_TD_W-1:0] adm_desc,
    output wire                      job_wr_valid,
    output wire [     `LG_JOB_W-1:0] job_wr_job,
    output wire [      `LG_JI_W-1:0] job_wr_info,
    output wire                      rel_req_valid,
    input  wire                      rel_req_ready,
    output wire [   `LG_TABLE_W-1:0] rel_req_table,
    output wire                      rel_req_slot,
    output wire                      rej_valid,
    input  wire                      rej_ready,
    output wire [   `LG_QUEUE_W-1:0] rej_queue,
    output wire [              31:0] rej_tag,
    output wire [               7:0] rej_cause,
    output wire [               7:0] rej_table
);

    localparam NQ = `LG_NUM_QUEUES;

    localparam [2:0] ADM_IDLE = 3'd0;
    localparam [2:0] ADM_CHECK = 3'd1;
    localparam [2:0] ADM_QUERY = 3'd2;
    localparam [2:0] ADM_DECIDE = 3'd3;
    localparam [2:0] ADM_RELEASE = 3'd4;
    localparam [2:0] ADM_REJECT = 3'd5;

    reg  [            2:0] state_reg;
    reg  [`LG_QUEUE_W-1:0] queue_reg;
    reg                    job_bit_reg;
    reg  [            7:0] cause_reg;
    reg                    defined_reg;
    reg                    slot_reg;

    // Queues that may admit
    wire [         NQ-1:0] eligible;
    wire [         NQ-1:0] eligible_grant;
    wire [`LG_QUEUE_W-1:0] eligible_index;
    wire                   eligible_any;

    genvar q;

    generate
        for (q = 0; q < NQ; q = q + 1) begin : g_eligible
            wire free_first = !job_valid[2*q];
            wire free_second = !job_valid[2*q+1];

            // A FENCE job also waits for the records of rejected jobs
            assign eligible[q] = q_running[q] && init_done && desc_valid[q] && cq_room[q]
                                 && (free_first || free_second)
                                 && (!desc_fence[q] || cq_settled[q]);
        end
    endgenerate

    wire start = (state_reg == ADM_IDLE) && eligible_any;

    lg_rr_arb #(
        .N    (NQ),
        .IDX_W(`LG_QUEUE_W)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (eligible),
        .advance    (start),
        .grant      (eligible_grant),
        .grant_index(eligible_index),
        .grant_valid(eligible_any)
    );

    assign rd_en         = start;
    assign rd_queue      = eligible_index;
    assign consume_valid = start;
    assign consume_queue = eligible_index;
    assign busy          = (state_reg != ADM_IDLE);
    assign busy_queue    = queue_reg;

    // Descriptor fields
    wire [7:0] desc_op = rd_desc[`LG_JD_OP+:8];
    wire [7:0] desc_table = rd_desc[`LG_JD_TABLE+:8];
    wire desc_idx64 = rd_desc[`LG_JD_F_IDX64];
    wire [1:0] desc_oob = rd_desc[`LG_JD_OOB+:2];
    wire [63:0] idx_base = rd_desc[`LG_JD_IDX_BASE+:64];
    wire [63:0] off_base = rd_desc[`LG_JD_OFF_BASE+:64];
    wire [63:0] wgt_base = rd_desc[`LG_JD_WGT_BASE+:64];
    wire [63:0] out_base = rd_desc[`LG_JD_OUT_BASE+:64];
    wire [31:0] out_stride = rd_desc[`LG_JD_OUT_STRIDE+:32];
    wire [63:0] err_base = rd_desc[`LG_JD_ERR_BASE+:64];
    wire [63:0] state_base = rd_desc[`LG_JD_STATE_BASE+:64];
    wire is_update = (desc_op == {7'd0, `LG_OP_UPDATE});

    // Field checks
    wire field_bad = (desc_op > 8'd1) || (desc_table[7:`LG_TABLE_W] != 2'd0) || (desc_oob == 2'd3);

    wire [2:0] index_mask = desc_idx64 ? 3'd7 : 3'd3;
    wire align_bad = ((idx_base[2:0] & index_mask) != 3'd0) || ((off_base[2:0] & index_mask) != 3'd0)
                     || (wgt_base[1:0] != 2'd0) || (out_base[1:0] != 2'd0)
                     || (state_base[1:0] != 2'd0) || (out_stride[1:0] != 2'd0)
                     || (err_base[3:0] != 4'd0);

    wire no_update = is_update && !upd_present;

    reg [7:0] early_cause;

    always @(*) begin
        if (field_bad) begin
            early_cause = `LG_RJ_FIELD;
        end else if (align_bad) begin
            early_cause = `LG_RJ_ALIGN;
        end else if (no_update) begin
            early_cause = `LG_RJ_NO_UPDATE;
        end else begin
            early_cause = `LG_RJ_NONE;
        end
    end

    // Table checks
    wire [`LG_FMT_W-1:0] table_fmt = adm_desc[`LG_TD_FMT+:`LG_FMT_W];
    wire format_bad = is_update && (table_fmt != `LG_FMT_FP32) && (table_fmt != `LG_FMT_BF16)
                      && (table_fmt != `LG_FMT_FP16);
    wire decide_admit = (state_reg == ADM_DECIDE) && defined_reg && !format_bad;

    // Sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ADM_IDLE;
        end else begin
            case (state_reg)
                ADM_IDLE: begin
                    if (eligible_any) begin
                        state_reg <= ADM_CHECK;
                    end
                end
                ADM_CHECK: begin
                    state_reg <= ADM_QUERY;
                end
                ADM_QUERY: begin
                    state_reg <= (cause_reg == `LG_RJ_NONE) ? ADM_DECIDE : ADM_REJECT;
                end
                ADM_DECIDE: begin
                    if (!defined_reg) begin
                        state_reg <= ADM_REJECT;
                    end else if (format_bad) begin
                        state_reg <= ADM_RELEASE;
                    end else begin
                        state_reg <= ADM_IDLE;
                    end
                end
                ADM_RELEASE: begin
                    if (rel_req_ready) begin
                        state_reg <= ADM_REJECT;
                    end
                end
                ADM_REJECT: begin
                    if (rej_ready) begin
                        state_reg <= ADM_IDLE;
                    end
                end
                default: begin
                    state_reg <= ADM_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start) begin
            queue_reg   <= eligible_index;
            job_bit_reg <= job_valid[{eligible_index, 1'b0}];
        end
        if (state_reg == ADM_CHECK) begin
            cause_reg <= early_cause;
        end
        if (state_reg == ADM_QUERY) begin
            defined_reg <= adm_defined;
            slot_reg    <= adm_slot;
        end
        if (state_reg == ADM_DECIDE) begin
            if (!defined_reg) begin
                cause_reg <= `LG_RJ_TABLE;
            end else if (format_bad) begin
                cause_reg <= `LG_RJ_FORMAT;
            end
        end
    end

    // Table query
    assign adm_valid = (state_reg == ADM_QUERY) && (cause_reg == `LG_RJ_NONE);
    assign adm_table = desc_table[`LG_TABLE_W-1:0];

    // Job slot record
    reg [`LG_JI_W-1:0] info;

    always @(*) begin
        info                              = {`LG_JI_W{1'b0}};
        info[`LG_JI_VALID]                = 1'b1;
        info[`LG_JI_OP]                   = desc_op[0];
        info[`LG_JI_TABLE+:`LG_TABLE_W]   = desc_table[`LG_TABLE_W-1:0];
        info[`LG_JI_GEN_SLOT]             = slot_reg;
        info[`LG_JI_GEN+:`LG_GEN_W]       = adm_desc[`LG_TD_GEN+:`LG_GEN_W];
        info[`LG_JI_TAG+:32]              = rd_desc[`LG_JD_TAG+:32];
        info[`LG_JI_IDX64]                = desc_idx64;
        info[`LG_JI_RELAXED]              = rd_desc[`LG_JD_F_RELAXED];
        info[`LG_JI_OUT_BF16]             = rd_desc[`LG_JD_F_OUT_BF16];
        info[`LG_JI_OUT_STREAM]           = rd_desc[`LG_JD_F_OUT_STREAM];
        info[`LG_JI_POOL+:2]              = rd_desc[`LG_JD_POOL+:2];
        info[`LG_JI_OOB+:2]               = desc_oob;
        info[`LG_JI_OPT]                  = rd_desc[`LG_JD_OPT];
        info[`LG_JI_PAD+:64]              = rd_desc[`LG_JD_PAD+:64];
        info[`LG_JI_BAGS+:32]             = rd_desc[`LG_JD_BAGS+:32];
        info[`LG_JI_NUM_IDX+:32]          = rd_desc[`LG_JD_NUM_IDX+:32];
        info[`LG_JI_IDX_BASE+:64]         = idx_base;
        info[`LG_JI_OFF_BASE+:64]         = off_base;
        info[`LG_JI_WGT_BASE+:64]         = wgt_base;
        info[`LG_JI_OUT_BASE+:64]         = out_base;
        info[`LG_JI_OUT_STRIDE+:32]       = out_stride;
        info[`LG_JI_ERR_BASE+:64]         = err_base;
        info[`LG_JI_STATE_BASE+:64]       = state_base;
        info[`LG_JI_LR+:32]               = rd_desc[`LG_JD_LR+:32];
        info[`LG_JI_EPS+:32]              = rd_desc[`LG_JD_EPS+:32];
        info[`LG_JI_TBL_BASE+:64]         = adm_desc[`LG_TD_BASE+:64];
        info[`LG_JI_TBL_ROWS+:`LG_ROWS_W] = adm_desc[`LG_TD_ROWS+:`LG_ROWS_W];
        info[`LG_JI_TBL_DIM+:`LG_DIM_W]   = adm_desc[`LG_TD_DIM+:`LG_DIM_W];
        info[`LG_JI_TBL_FMT+:`LG_FMT_W]   = table_fmt;
        info[`LG_JI_TBL_STRIDE+:32]       = adm_desc[`LG_TD_STRIDE+:32];
        info[`LG_JI_TBL_CACHE]            = adm_desc[`LG_TD_CACHE];
    end

    assign job_wr_valid  = decide_admit;
    assign job_wr_job    = {queue_reg, job_bit_reg};
    assign job_wr_info   = info;

    // Count given back after a format reject
    assign rel_req_valid = (state_reg == ADM_RELEASE);
    assign rel_req_table = desc_table[`LG_TABLE_W-1:0];
    assign rel_req_slot  = slot_reg;

    // Rejection record
    assign rej_valid     = (state_reg == ADM_REJECT);
    assign rej_queue     = queue_reg;
    assign rej_tag       = rd_desc[`LG_JD_TAG+:32];
    assign rej_cause     = cause_reg;
    assign rej_table     = desc_table;

    wire unused_bits = |{eligible_grant, rd_desc[`LG_JD_F_FENCE], rd_desc[23:21], rd_desc[31:29], rd_desc[`LG_JD_OUT_STRIDE+32+:32]};

endmodule
