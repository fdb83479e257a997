`include "lg_defines.vh"

// Index front end of the update unit. It takes one UPDATE job at a time,
// reads its index array into a 16-beat reorder ring with stream reads of up
// to eight beats, and walks the indices in order through the pad and bounds
// rules and a row address pipeline. Each index leaves as one entry (row,
// skip or error record) in an output FIFO, and an end entry closes the job.
module lg_update_index #(
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      jctx_valid,
    input  wire [         JOB_W-1:0] jctx_job,
    input  wire [      `LG_XU_W-1:0] jctx_info,
    input  wire [      NUM_JOBS-1:0] job_valid,
    input  wire                      abort_valid,
    input  wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [`LG_NUM_QUEUES-1:0] abort_active,
    // Job intake
    input  wire                      ujob_valid,
    output wire                      ujob_ready,
    input  wire [         JOB_W-1:0] ujob_job,
    input  wire                      ctx_free,
    input  wire [               1:0] ctx_free_id,
    output wire                      busy,
    output wire [   `LG_QUEUE_W-1:0] busy_queue,
    // Index stream reads
    output wire                      req_valid,
    input  wire                      req_ready,
    output wire [    `LG_ADDR_W-1:0] req_addr,
    output wire [   `LG_BEATS_W-1:0] req_beats,
    output wire [  `LG_SR_TAG_W-1:0] req_tag,
    input  wire                      beat_valid,
    input  wire [  `LG_SR_TAG_W-1:0] beat_tag,
    input  wire [    `LG_DATA_W-1:0] beat_data,
    input  wire [               1:0] beat_resp,
    input  wire                      beat_last,
    // Index entries
    output wire                      ix_valid,
    input  wire                      ix_ready,
    output wire [               1:0] ix_kind,
    output wire [               1:0] ix_ctx,
    output wire [         JOB_W-1:0] ix_job,
    output wire [     `LG_POS_W-1:0] ix_pos,
    output wire [     `LG_KEY_W-1:0] ix_key,
    output wire [    `LG_ADDR_W-1:0] ix_row_addr,
    output wire [    `LG_ADDR_W-1:0] ix_grad_addr,
    output wire [    `LG_ADDR_W-1:0] ix_state_addr,
    output wire [   `LG_BEATS_W-1:0] ix_row_beats,
    output wire [   `LG_BEATS_W-1:0] ix_grad_beats,
    output wire                      ix_adagrad,
    output wire [      `LG_EC_W-1:0] ix_cause,
    output wire [               1:0] ix_resp
);

    localparam RING = 16;
    localparam RING_W = 4;
    localparam OUT_DEPTH = 8;
    localparam BEATS_LEFT_W = 30;

    // Entry kinds
    localparam [1:0] KIND_ROW = 2'd0;
    localparam [1:0] KIND_SKIP = 2'd1;
    localparam [1:0] KIND_RECORD = 2'd2;
    localparam [1:0] KIND_END = 2'd3;

    // Front end states
    localparam [2:0] FE_IDLE = 3'd0;
    localparam [2:0] FE_CAPTURE = 3'd1;
    localparam [2:0] FE_SIZE = 3'd2;
    localparam [2:0] FE_RUN = 3'd3;
    localparam [2:0] FE_DRAIN = 3'd4;
    localparam [2:0] FE_CLOSE = 3'd5;
    localparam [2:0] FE_FLUSH = 3'd6;

    reg [2:0] state_reg;

    // Job fields that the front end reads, one context entry per job slot
    localparam FIELD_W = 64 + 32 + 1 + 64 + 2 + 1 + 64 + 64 + 64 + `LG_ROWS_W + `LG_DIM_W + `LG_FMT_W + 32 +
                         `LG_TABLE_W + 1;

    reg [JOB_W-1:0] job_reg;
    reg [1:0] ctx_reg;
    reg [FIELD_W-1:0] fields_reg;
    wire [FIELD_W-1:0] fields_read;

    wire [FIELD_W-1:0] fields_write = {
        jctx_info[`LG_XU_IDX_BASE+:64],
        jctx_info[`LG_XU_NUM_IDX+:32],
        jctx_info[`LG_XU_IDX64],
        jctx_info[`LG_XU_PAD+:64],
        jctx_info[`LG_XU_OOB+:2],
        jctx_info[`LG_XU_OPT],
        jctx_info[`LG_XU_GRAD_BASE+:64],
        jctx_info[`LG_XU_STATE_BASE+:64],
        jctx_info[`LG_XU_TBL_BASE+:64],
        jctx_info[`LG_XU_TBL_ROWS+:`LG_ROWS_W],
        jctx_info[`LG_XU_TBL_DIM+:`LG_DIM_W],
        jctx_info[`LG_XU_TBL_FMT+:`LG_FMT_W],
        jctx_info[`LG_XU_TBL_STRIDE+:32],
        jctx_info[`LG_XU_TABLE+:`LG_TABLE_W],
        jctx_info[`LG_XU_GEN_SLOT]
    };

    // The read is qualified with the reset because the state is random before
    // the first reset edge, and nothing read then is used
    lg_job_ctx #(
        .WIDTH   (FIELD_W),
        .READS   (1),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_job_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (fields_write),
        .rd_valid (rst_n && (state_reg == FE_CAPTURE)),
        .rd_job   (job_reg),
        .rd_data  (fields_read)
    );

    wire [63:0] idx_base = fields_reg[FIELD_W-1-:64];
    wire [31:0] num_idx = fields_reg[FIELD_W-65-:32];
    wire idx64 = fields_reg[FIELD_W-97];
    wire [63:0] pad = fields_reg[FIELD_W-98-:64];
    wire [1:0] oob = fields_reg[FIELD_W-162-:2];
    wire adagrad = fields_reg[FIELD_W-164];
    wire [63:0] grad_base = fields_reg[FIELD_W-165-:64];
    wire [63:0] state_base = fields_reg[FIELD_W-229-:64];
    wire [63:0] tbl_base = fields_reg[FIELD_W-293-:64];
    wire [`LG_ROWS_W-1:0] rows = fields_reg[FIELD_W-357-:`LG_ROWS_W];
    wire [`LG_DIM_W-1:0] dim = fields_reg[`LG_FMT_W+32+`LG_TABLE_W+1+:`LG_DIM_W];
    wire [`LG_FMT_W-1:0] fmt = fields_reg[32+`LG_TABLE_W+1+:`LG_FMT_W];
    wire [31:0] stride = fields_reg[`LG_TABLE_W+1+:32];
    wire [`LG_TABLE_W-1:0] table_id = fields_reg[1+:`LG_TABLE_W];
    wire gen_slot = fields_reg[0];
    wire [`LG_QUEUE_W-1:0] queue = job_reg[JOB_W-1:1];

    // Abort of the job's queue. A job taken while its queue is aborting is
    // cancelled here, since lg_queue holds such a job until it is taken.
    reg aborting_reg;
    wire                   abort_hit = ((abort_valid && abort_mask[queue]) || abort_active[queue])
        && (state_reg != FE_IDLE);

    // Intake
    wire take_job = (state_reg == FE_IDLE) && ujob_valid && ctx_free;

    assign ujob_ready = take_job;

    // Read and walk registers
    reg [`LG_ADDR_W-1:0] rd_addr_reg;
    reg [BEATS_LEFT_W-1:0] rd_left_reg;
    reg [31:0] idx_left_reg;
    reg [`LG_POS_W-1:0] pos_reg;
    reg [`LG_ADDR_W-1:0] grad_addr_reg;
    reg [63:0] rows_last_reg;
    reg [12:0] row_bytes_reg;
    reg [12:0] grad_bytes_reg;

    // Reorder ring
    reg [RING-1:0] ring_valid_reg;
    reg [2*RING-1:0] ring_resp_reg;
    reg [3*RING-1:0] ring_count_reg;
    reg [RING_W:0] alloc_reg;
    reg [RING_W:0] head_reg;
    reg [4:0] reqs_out_reg;

    // Request register
    reg req_valid_reg;
    reg [`LG_ADDR_W-1:0] req_addr_reg;
    reg [`LG_BEATS_W-1:0] req_beats_reg;
    reg [RING_W-1:0] req_start_reg;

    wire [3:0] block_room = 4'd8 - {1'b0, rd_addr_reg[8:6]};
    wire [3:0] want = (rd_left_reg < {{(BEATS_LEFT_W - 4) {1'b0}}, block_room}) ? rd_left_reg[3:0] : block_room;
    wire [RING_W:0] ring_used = alloc_reg - head_reg;
    wire [RING_W:0] ring_free = RING[RING_W:0] - ring_used;
    wire issue = (state_reg == FE_RUN) && !aborting_reg && (rd_left_reg != {BEATS_LEFT_W{1'b0}})
                 && (!req_valid_reg || req_ready) && ({1'b0, want} <= ring_free) && (reqs_out_reg != 5'd31);
    wire req_take = req_valid_reg && req_ready;

    // A request of an aborted job that is not yet taken is withdrawn, so
    // the abort never waits for the read arbiter behind other queues' reads
    always @(posedge clk) begin
        if (!rst_n) begin
            req_valid_reg <= 1'b0;
        end else if (issue) begin
            req_valid_reg <= 1'b1;
        end else if (req_ready || aborting_reg) begin
            req_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            req_addr_reg  <= {rd_addr_reg[`LG_ADDR_W-1:6], 6'd0};
            req_beats_reg <= {3'd0, want};
            req_start_reg <= alloc_reg[RING_W-1:0];
        end
    end

    assign req_valid = req_valid_reg;
    assign req_addr  = req_addr_reg;
    assign req_beats = req_beats_reg;
    assign req_tag   = {1'b1, 3'd0, req_start_reg};

    // Beat landing: the tag names the request's first ring position, and the
    // beats of one request come in order
    wire [RING_W-1:0] land_start = beat_tag[RING_W-1:0];
    wire [2:0] land_count = ring_count_reg[land_start*3+:3];
    wire [RING_W-1:0] land_pos = land_start + {1'b0, land_count};

    // Walk
    reg beat_loaded_reg;
    reg beat_pending_reg;
    reg [`LG_DATA_W-1:0] beat_reg;
    reg [1:0] beat_resp_reg;
    reg [3:0] lane_reg;
    wire [`LG_DATA_W-1:0] ring_rd_data;
    wire [RING_W-1:0] head_pos = head_reg[RING_W-1:0];
    wire [RING_W-1:0] loaded_pos = head_pos - 1'b1;
    wire [3:0] lane_last = idx64 ? 4'd7 : 4'd15;

    // Pipeline credit: entries in flight plus the FIFO never pass its depth
    wire [3:0] out_count;
    reg [2:0] inflight;
    wire credit = ({1'b0, out_count} + {2'b00, inflight}) < OUT_DEPTH[4:0];

    wire load_beat = (state_reg == FE_RUN) && !aborting_reg && !beat_loaded_reg && !beat_pending_reg
                     && ring_valid_reg[head_pos];
    wire step = (state_reg == FE_RUN) && !aborting_reg && beat_loaded_reg && credit
                && (idx_left_reg != 32'd0);
    wire beat_end = step && ((lane_reg == lane_last) || (idx_left_reg == 32'd1));
    wire walk_done = (idx_left_reg == 32'd0);

    lg_ram_1r1w #(
        .WIDTH (`LG_DATA_W),
        .DEPTH (RING),
        .ADDR_W(RING_W),
        .GROUPS(1)
    ) u_ring (
        .clk    (clk),
        .wr_en  (beat_valid),
        .wr_mask(1'b1),
        .wr_addr(land_pos),
        .wr_data(beat_data),
        .rd_en  (load_beat),
        .rd_addr(head_pos),
        .rd_data(ring_rd_data)
    );

    // End entry once the walk is over, or once an aborted job has its reads back
    wire close_now = (state_reg == FE_CLOSE) && credit;

    // Front end control
    wire [35:0] span_bytes = (idx64 ? {1'b0, num_idx, 3'd0} : {2'b00, num_idx, 2'd0}) + {30'd0, idx_base[5:0]};

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= FE_IDLE;
            aborting_reg     <= 1'b0;
            reqs_out_reg     <= 5'd0;
            ring_valid_reg   <= {RING{1'b0}};
            alloc_reg        <= {(RING_W + 1) {1'b0}};
            head_reg         <= {(RING_W + 1) {1'b0}};
            beat_loaded_reg  <= 1'b0;
            beat_pending_reg <= 1'b0;
        end else begin
            case (state_reg)
                FE_IDLE: begin
                    aborting_reg <= 1'b0;
                    if (take_job) begin
                        state_reg <= FE_CAPTURE;
                    end
                end
                FE_CAPTURE: state_reg <= FE_SIZE;
                FE_SIZE:    state_reg <= FE_RUN;
                FE_RUN: begin
                    if (aborting_reg || abort_hit) begin
                        state_reg <= FE_DRAIN;
                    end else if (walk_done) begin
                        state_reg <= FE_CLOSE;
                    end
                end
                FE_DRAIN: begin
                    if ((reqs_out_reg == 5'd0) && !req_valid_reg) begin
                        state_reg <= FE_CLOSE;
                    end
                end
                FE_CLOSE: begin
                    if (close_now) begin
                        state_reg <= FE_FLUSH;
                    end
                end
                default: begin
                    // The job's fields stay put until its last entry is out
                    if (inflight == 3'd0) begin
                        state_reg <= FE_IDLE;
                    end
                end
            endcase

            if (abort_hit) begin
                aborting_reg <= 1'b1;
            end

            // Outstanding requests
            case ({
                req_take, beat_valid && beat_last
            })
                2'b10:   reqs_out_reg <= reqs_out_reg + 5'd1;
                2'b01:   reqs_out_reg <= reqs_out_reg - 5'd1;
                default: reqs_out_reg <= reqs_out_reg;
            endcase

            if (issue) begin
                alloc_reg <= alloc_reg + {1'b0, want};
            end
            if (beat_valid) begin
                ring_valid_reg[land_pos] <= 1'b1;
            end
            if (load_beat) begin
                ring_valid_reg[head_pos] <= 1'b0;
                head_reg                 <= head_reg + 1'b1;
            end
            beat_pending_reg <= load_beat;
            if (beat_pending_reg) begin
                beat_loaded_reg <= 1'b1;
            end else if (beat_end) begin
                beat_loaded_reg <= 1'b0;
            end

            // An aborted job leaves the ring empty behind its last late beat
            if ((state_reg == FE_CLOSE) && aborting_reg) begin
                ring_valid_reg   <= {RING{1'b0}};
                head_reg         <= alloc_reg;
                beat_loaded_reg  <= 1'b0;
                beat_pending_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (take_job) begin
            job_reg <= ujob_job;
            ctx_reg <= ctx_free_id;
        end
        if (state_reg == FE_CAPTURE) begin
            fields_reg <= fields_read;
        end
        if (state_reg == FE_SIZE) begin
            rd_addr_reg <= {idx_base[`LG_ADDR_W-1:6], 6'd0};
            rd_left_reg    <= (num_idx == 32'd0) ? {BEATS_LEFT_W{1'b0}} :
                              span_bytes[35:6] + {29'd0, |span_bytes[5:0]};
            idx_left_reg <= num_idx;
            pos_reg <= {`LG_POS_W{1'b0}};
            grad_addr_reg <= grad_base;
            rows_last_reg <= {31'd0, rows} - 64'd1;
            lane_reg <= idx64 ? {1'b0, idx_base[5:3]} : idx_base[5:2];
            row_bytes_reg <= (fmt == `LG_FMT_FP32) ? {dim, 2'b00} : {1'b0, dim, 1'b0};
            grad_bytes_reg <= {dim, 2'b00};
        end
        if (issue) begin
            rd_addr_reg <= {rd_addr_reg[`LG_ADDR_W-1:9] + 1'b1, 9'd0};
            rd_left_reg <= rd_left_reg - {{(BEATS_LEFT_W - 4) {1'b0}}, want};
        end
        if (issue) begin
            ring_count_reg[alloc_reg[RING_W-1:0]*3+:3] <= 3'd0;
        end
        if (beat_valid) begin
            ring_count_reg[land_start*3+:3] <= land_count + 3'd1;
            ring_resp_reg[land_pos*2+:2]    <= beat_resp;
        end
        if (beat_pending_reg) begin
            beat_reg      <= ring_rd_data;
            beat_resp_reg <= ring_resp_reg[loaded_pos*2+:2];
        end
        if (step) begin
            idx_left_reg  <= idx_left_reg - 32'd1;
            pos_reg       <= pos_reg + 1'b1;
            grad_addr_reg <= grad_addr_reg + {51'd0, grad_bytes_reg};
            lane_reg      <= beat_end ? 4'd0 : lane_reg + 4'd1;
        end
    end

    // X0: the index, sign-extended to 64 bits
    reg                   x0_valid_reg;
    reg                   x0_end_reg;
    reg  [          63:0] x0_value_reg;
    reg  [           1:0] x0_resp_reg;
    reg  [ `LG_POS_W-1:0] x0_pos_reg;
    reg  [`LG_ADDR_W-1:0] x0_grad_reg;

    wire [          31:0] word32 = beat_reg[lane_reg*32+:32];
    wire [          63:0] word64 = beat_reg[lane_reg[2:0]*64+:64];

    always @(posedge clk) begin
        if (!rst_n) begin
            x0_valid_reg <= 1'b0;
        end else begin
            x0_valid_reg <= step || close_now;
        end
    end

    always @(posedge clk) begin
        x0_end_reg   <= close_now;
        x0_value_reg <= idx64 ? word64 : {{32{word32[31]}}, word32};
        x0_resp_reg  <= beat_resp_reg;
        x0_pos_reg   <= pos_reg;
        x0_grad_reg  <= grad_addr_reg;
    end

    // X1: pad, bounds and the oob mode
    reg x1_valid_reg;
    reg [1:0] x1_kind_reg;
    reg [`LG_EC_W-1:0] x1_cause_reg;
    reg [1:0] x1_resp_reg;
    reg [31:0] x1_row_reg;
    reg [`LG_POS_W-1:0] x1_pos_reg;
    reg [`LG_ADDR_W-1:0] x1_grad_reg;

    wire x0_failed = x0_resp_reg[1];
    wire x0_pad = (x0_value_reg == pad);
    wire x0_negative = x0_value_reg[63];
    wire x0_high = (x0_value_reg[63:`LG_ROWS_W] != {(64 - `LG_ROWS_W) {1'b0}}) ||
                   (x0_value_reg[`LG_ROWS_W-1:0] >= rows);
    wire x0_oob = x0_negative || x0_high;
    reg [1:0] x0_kind;
    reg [`LG_EC_W-1:0] x0_cause;
    reg [31:0] x0_row;

    always @(*) begin
        x0_kind  = KIND_ROW;
        x0_cause = `LG_EC_NONE;
        x0_row   = x0_value_reg[31:0];
        if (x0_end_reg) begin
            x0_kind = KIND_END;
        end else if (x0_failed) begin
            x0_kind  = KIND_RECORD;
            x0_cause = `LG_EC_INDEX_READ;
        end else if (x0_pad) begin
            x0_kind = KIND_SKIP;
        end else if (x0_oob) begin
            case (oob)
                `LG_OOB_ERROR: begin
                    x0_kind  = KIND_RECORD;
                    x0_cause = `LG_EC_OOB;
                end
                `LG_OOB_SKIP: x0_kind = KIND_SKIP;
                default:      x0_row = x0_negative ? 32'd0 : rows_last_reg[31:0];
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            x1_valid_reg <= 1'b0;
        end else begin
            x1_valid_reg <= x0_valid_reg;
        end
    end

    always @(posedge clk) begin
        x1_kind_reg  <= x0_kind;
        x1_cause_reg <= x0_cause;
        x1_resp_reg  <= x0_failed ? x0_resp_reg : 2'b00;
        x1_row_reg   <= x0_row;
        x1_pos_reg   <= x0_pos_reg;
        x1_grad_reg  <= x0_grad_reg;
    end

    // X2: four 16 x 16 partial products of row x stride
    reg                  x2_valid_reg;
    reg [           1:0] x2_kind_reg;
    reg [  `LG_EC_W-1:0] x2_cause_reg;
    reg [           1:0] x2_resp_reg;
    reg [          31:0] x2_row_reg;
    reg [ `LG_POS_W-1:0] x2_pos_reg;
    reg [`LG_ADDR_W-1:0] x2_grad_reg;
    reg [          31:0] x2_low_reg;
    reg [          31:0] x2_mid_a_reg;
    reg [          31:0] x2_mid_b_reg;
    reg [          31:0] x2_high_reg;

    // X3: product, and the state address in its own add
    reg                  x3_valid_reg;
    reg [           1:0] x3_kind_reg;
    reg [  `LG_EC_W-1:0] x3_cause_reg;
    reg [           1:0] x3_resp_reg;
    reg [          31:0] x3_row_reg;
    reg [ `LG_POS_W-1:0] x3_pos_reg;
    reg [`LG_ADDR_W-1:0] x3_grad_reg;
    reg [          63:0] x3_product_reg;
    reg [`LG_ADDR_W-1:0] x3_state_reg;

    // X4: row address
    reg                  x4_valid_reg;
    reg [           1:0] x4_kind_reg;
    reg [  `LG_EC_W-1:0] x4_cause_reg;
    reg [           1:0] x4_resp_reg;
    reg [          31:0] x4_row_reg;
    reg [ `LG_POS_W-1:0] x4_pos_reg;
    reg [`LG_ADDR_W-1:0] x4_grad_reg;
    reg [`LG_ADDR_W-1:0] x4_state_reg;
    reg [`LG_ADDR_W-1:0] x4_row_addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            x2_valid_reg <= 1'b0;
            x3_valid_reg <= 1'b0;
            x4_valid_reg <= 1'b0;
        end else begin
            x2_valid_reg <= x1_valid_reg;
            x3_valid_reg <= x2_valid_reg;
            x4_valid_reg <= x3_valid_reg;
        end
    end

    always @(posedge clk) begin
        x2_kind_reg <= x1_kind_reg;
        x2_cause_reg <= x1_cause_reg;
        x2_resp_reg <= x1_resp_reg;
        x2_row_reg <= x1_row_reg;
        x2_pos_reg <= x1_pos_reg;
        x2_grad_reg <= x1_grad_reg;
        x2_low_reg <= x1_row_reg[15:0] * stride[15:0];
        x2_mid_a_reg <= x1_row_reg[15:0] * stride[31:16];
        x2_mid_b_reg <= x1_row_reg[31:16] * stride[15:0];
        x2_high_reg <= x1_row_reg[31:16] * stride[31:16];

        x3_kind_reg <= x2_kind_reg;
        x3_cause_reg <= x2_cause_reg;
        x3_resp_reg <= x2_resp_reg;
        x3_row_reg <= x2_row_reg;
        x3_pos_reg <= x2_pos_reg;
        x3_grad_reg <= x2_grad_reg;
        x3_product_reg  <= {32'd0, x2_low_reg} + {15'd0, {1'b0, x2_mid_a_reg} + {1'b0, x2_mid_b_reg}, 16'd0} +
                           {x2_high_reg, 32'd0};
        x3_state_reg <= state_base + {30'd0, x2_row_reg, 2'b00};

        x4_kind_reg <= x3_kind_reg;
        x4_cause_reg <= x3_cause_reg;
        x4_resp_reg <= x3_resp_reg;
        x4_row_reg <= x3_row_reg;
        x4_pos_reg <= x3_pos_reg;
        x4_grad_reg <= x3_grad_reg;
        x4_state_reg <= x3_state_reg;
        x4_row_addr_reg <= tbl_base + x3_product_reg;
    end

    always @(*) begin
        inflight = {2'b00, x0_valid_reg} + {2'b00, x1_valid_reg} + {2'b00, x2_valid_reg} + {2'b00, x3_valid_reg} +
                   {2'b00, x4_valid_reg};
    end

    // Spans in beats
    wire [           12:0] row_end = row_bytes_reg + {7'd0, x4_row_addr_reg[5:0]};
    wire [           12:0] grad_end = grad_bytes_reg + {7'd0, x4_grad_reg[5:0]};
    wire [`LG_BEATS_W-1:0] row_span = row_end[12:6] + {6'd0, |row_end[5:0]};
    wire [`LG_BEATS_W-1:0] grad_span = grad_end[12:6] + {6'd0, |grad_end[5:0]};

    // Output FIFO
    localparam ENTRY_W = 2 + 2 + JOB_W + `LG_POS_W + `LG_KEY_W + 3 * `LG_ADDR_W + 2 * `LG_BEATS_W + 1 +
                         `LG_EC_W + 2;

    wire [ENTRY_W-1:0] entry_in = {
        x4_kind_reg,
        ctx_reg,
        job_reg,
        x4_pos_reg,
        table_id,
        gen_slot,
        x4_row_reg,
        x4_row_addr_reg,
        x4_grad_reg,
        x4_state_reg,
        row_span,
        grad_span,
        adagrad,
        x4_cause_reg,
        x4_resp_reg
    };
    wire [ENTRY_W-1:0] entry_out;
    wire out_in_ready;

    lg_fifo #(
        .WIDTH (ENTRY_W),
        .DEPTH (OUT_DEPTH),
        .ADDR_W(3)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(x4_valid_reg),
        .s_ready(out_in_ready),
        .s_data (entry_in),
        .m_valid(ix_valid),
        .m_ready(ix_ready),
        .m_data (entry_out),
        .count  (out_count)
    );

    assign {ix_kind, ix_ctx, ix_job, ix_pos, ix_key, ix_row_addr, ix_grad_addr, ix_state_addr, ix_row_beats,
            ix_grad_beats, ix_adagrad, ix_cause, ix_resp} = entry_out;

    assign busy = (state_reg != FE_IDLE);
    assign busy_queue = queue;

    wire unused_bits = |{out_in_ready, rows_last_reg[63:32], rd_addr_reg[5:0], beat_tag[`LG_SR_TAG_W-1:RING_W]};

    // The data half reads lr and eps
    wire unused_fields = |jctx_info[`LG_XU_TBL_STRIDE-1:`LG_XU_LR];

endmodule
