`include "lg_defines.vh"

// Pools converted row chunks into one FP32 accumulator per (lane, group) for
// the eight bag lanes. Every chunk goes through the weight multiplier (weight
// 1.0 outside WSUM) and then the adder, or the max for MAX, and a sum is
// forwarded back to the adder input so one (lane, group, half) can take a new
// chunk every four cycles. A bag closes on its end marker once its chunks have
// been written back, and lg_output then reads it out or discards it.
module lg_reduce #(
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      abort_valid,
    input  wire [                `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [                `LG_NUM_QUEUES-1:0] reduce_q_busy,
    input  wire                                      jctx_valid,
    input  wire [                         JOB_W-1:0] jctx_job,
    input  wire [                      `LG_XR_W-1:0] jctx_info,
    input  wire [                      NUM_JOBS-1:0] job_valid,
    input  wire                                      frm_valid,
    input  wire [                    `LG_LANE_W-1:0] frm_lane,
    input  wire [                         JOB_W-1:0] frm_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bag number matters only to lg_output
    input  wire [                     `LG_BAG_W-1:0] frm_bag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                      cv_valid,
    input  wire [                    `LG_LANE_W-1:0] cv_lane,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane already names the job, and update chunks belong to lg_update
    input  wire [                         JOB_W-1:0] cv_job,
    input  wire                                      cv_update,
    input  wire [                   `LG_USLOT_W-1:0] cv_uslot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   `LG_GROUP_W-1:0] cv_group,
    input  wire [                     `LG_LANES-1:0] cv_mask,
    input  wire                                      cv_first,
    /* verilator lint_off UNUSEDSIGNAL */
    // Rows need no closing step, the end marker closes the bag
    input  wire                                      cv_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `LG_LANE_DATA_W-1:0] cv_data,
    input  wire [                              31:0] cv_weight,
    input  wire                                      cv_end,
    input  wire [                  `LG_BAGLEN_W-1:0] cv_count,
    input  wire [                      `LG_EC_W-1:0] cv_cause,
    input  wire [                               1:0] cv_resp,
    input  wire [                     `LG_POS_W-1:0] cv_pos,
    output wire                                      cv_ready_reduce,
    output wire [`LG_NUM_LANES*`LG_NUM_GROUPS*2-1:0] acc_busy,
    output wire [                 `LG_NUM_LANES-1:0] lane_done,
    output wire [        `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause,
    output wire [               `LG_NUM_LANES*2-1:0] lane_resp,
    output wire [       `LG_NUM_LANES*`LG_POS_W-1:0] lane_pos,
    input  wire                                      ro_req_valid,
    output wire                                      ro_req_ready,
    input  wire [                    `LG_LANE_W-1:0] ro_req_lane,
    input  wire                                      ro_req_discard,
    output wire                                      ro_valid,
    input  wire                                      ro_ready,
    output wire [                    `LG_LANE_W-1:0] ro_lane,
    output wire [                   `LG_GROUP_W-1:0] ro_group,
    output wire [               `LG_LANE_DATA_W-1:0] ro_data,
    output wire [                     `LG_LANES-1:0] ro_mask,
    output wire                                      ro_last
);

    localparam LANES = `LG_NUM_LANES;
    localparam ADDR_W = `LG_LANE_W + `LG_GROUP_W;
    localparam DEPTH = `LG_NUM_LANES * `LG_NUM_GROUPS;
    localparam [31:0] FP_ONE = 32'h3F800000;

    // Pipeline stages after the accepting cycle. Stage 3 is the adder and max
    // input, a max result is written in stage 4 and a sum in stage 7.
    localparam STAGES = 8;
    localparam STAGE_READ = 2;
    localparam STAGE_OPERAND = 3;
    localparam STAGE_MAX_WRITE = 4;
    localparam STAGE_SUM_WRITE = 7;
    localparam STAGE_HOLD = 8;

    // Stage fields
    localparam F_LO = 0;
    localparam F_HI = 1;
    localparam F_FIRST = 2;
    localparam F_MAX = 3;
    localparam F_GROUP = 4;
    localparam F_LANE = F_GROUP + `LG_GROUP_W;
    localparam F_W = F_LANE + `LG_LANE_W;

    genvar g;

    // Lane state
    reg [LANES-1:0] lane_active_reg;
    reg [LANES-1:0] lane_drop_reg;
    reg [LANES-1:0] lane_closing_reg;
    reg [LANES-1:0] lane_done_reg;
    reg [LANES-1:0] recip_need_reg;
    reg [JOB_W-1:0] lane_job_reg[0:LANES-1];
    reg [1:0] lane_pool_reg[0:LANES-1];
    reg [`LG_DIM_W-1:0] lane_dim_reg[0:LANES-1];
    reg [`LG_BAGLEN_W-1:0] lane_count_reg[0:LANES-1];
    reg [`LG_EC_W-1:0] lane_cause_reg[0:LANES-1];
    reg [1:0] lane_resp_reg[0:LANES-1];
    reg [`LG_POS_W-1:0] lane_pos_reg[0:LANES-1];
    reg [31:0] lane_recip_reg[0:LANES-1];

    // Stage registers
    reg [STAGES:1] stage_valid_reg;
    reg [F_W-1:0] stage_reg[1:STAGES];

    // Input chunk
    wire in_mine = cv_valid && !cv_update;
    wire in_lo = |cv_mask[`LG_LANES/2-1:0];
    wire in_hi = |cv_mask[`LG_LANES-1:`LG_LANES/2];
    wire [1:0] in_pool = lane_pool_reg[cv_lane];
    wire in_max = (in_pool == `LG_POOL_MAX);
    wire in_drop = lane_drop_reg[cv_lane] || !lane_active_reg[cv_lane];
    wire in_data = in_mine && !cv_end && !in_drop;
    wire [F_W-1:0] in_fields = {cv_lane, cv_group, in_max, cv_first, in_hi, in_lo};
    wire [31:0] in_weight = (in_pool == `LG_POOL_WSUM) ? cv_weight : FP_ONE;

    // Same (lane, group) with an overlapping half
    function key_match;
        input [F_W-1:0] first;
        input [F_W-1:0] second;
        begin
            key_match = (first[F_W-1:F_GROUP] == second[F_W-1:F_GROUP]) &&
                        ((first[F_LO] && second[F_LO]) || (first[F_HI] && second[F_HI]));
        end
    endfunction

    // Hazards: a chunk of the same (lane, group, half) taken in the last three
    // cycles, or a max write that would meet a sum write of a chunk taken
    // three cycles ago.
    reg hazard;
    always @(*) begin : p_hazard
        integer s;

        hazard = 1'b0;
        for (s = 1; s <= STAGE_OPERAND; s = s + 1) begin
            if (stage_valid_reg[s] && key_match(stage_reg[s], in_fields)) begin
                hazard = 1'b1;
            end
        end
    end

    wire collision = in_max && stage_valid_reg[STAGE_OPERAND] && !stage_reg[STAGE_OPERAND][F_MAX];

    // Readout reservation of the RAM read port. Holding the input for one
    // cycle frees the read stage two cycles later.
    wire ro_rd_want;
    wire ro_rd_grant;
    wire [`LG_LANE_W-1:0] ro_rd_lane;
    wire [`LG_GROUP_W-1:0] ro_rd_group;
    reg ro_block_prev_reg;
    wire acc_read = stage_valid_reg[STAGE_READ] && !stage_reg[STAGE_READ][F_FIRST];
    wire ro_block = ro_rd_want && acc_read && !ro_block_prev_reg;

    wire in_stall = in_data && (hazard || collision || ro_block);
    wire in_take = in_mine && !in_stall;
    wire in_op = in_take && !cv_end && !in_drop;
    wire in_close = in_take && cv_end && !in_drop;

    assign ro_rd_grant     = ro_rd_want && !acc_read;
    assign cv_ready_reduce = !in_stall;

    always @(posedge clk) begin
        if (!rst_n) begin
            ro_block_prev_reg <= 1'b0;
        end else begin
            ro_block_prev_reg <= ro_block;
        end
    end

    // Stage pipeline
    always @(posedge clk) begin
        if (!rst_n) begin
            stage_valid_reg <= {STAGES{1'b0}};
        end else begin
            stage_valid_reg <= {stage_valid_reg[STAGES-1:1], in_op};
        end
    end

    always @(posedge clk) begin : p_stages
        integer s;

        stage_reg[1] <= in_fields;
        for (s = 2; s <= STAGES; s = s + 1) begin
            stage_reg[s] <= stage_reg[s-1];
        end
    end

    wire [F_W-1:0] operand_fields = stage_reg[STAGE_OPERAND];
    wire [F_W-1:0] sum_fields = stage_reg[STAGE_SUM_WRITE];
    wire [F_W-1:0] hold_fields = stage_reg[STAGE_HOLD];
    wire [F_W-1:0] max_fields = stage_reg[STAGE_MAX_WRITE];
    wire [ADDR_W-1:0] read_addr = stage_reg[STAGE_READ][F_W-1:F_GROUP];

    // Forwarding per half, from the adder output or the held sum
    wire sum_valid = stage_valid_reg[STAGE_SUM_WRITE] && !sum_fields[F_MAX];
    wire hold_valid = stage_valid_reg[STAGE_HOLD] && !hold_fields[F_MAX];
    wire same_sum = (sum_fields[F_W-1:F_GROUP] == operand_fields[F_W-1:F_GROUP]);
    wire same_hold = (hold_fields[F_W-1:F_GROUP] == operand_fields[F_W-1:F_GROUP]);
    wire [1:0] from_sum = {2{sum_valid && same_sum}} & sum_fields[F_HI:F_LO] &
                          operand_fields[F_HI:F_LO];
    wire [1:0] from_hold = {2{hold_valid && same_hold}} & hold_fields[F_HI:F_LO] &
                           operand_fields[F_HI:F_LO];

    // Accumulator RAM
    wire max_write = stage_valid_reg[STAGE_MAX_WRITE] && max_fields[F_MAX];
    wire ram_wr_en = max_write || sum_valid;
    wire [ADDR_W-1:0] ram_wr_addr = max_write ? max_fields[F_W-1:F_GROUP] : sum_fields[F_W-1:F_GROUP];
    wire [1:0] ram_wr_mask = max_write ? max_fields[F_HI:F_LO] : sum_fields[F_HI:F_LO];
    wire [`LG_LANE_DATA_W-1:0] ram_wr_data;
    wire ram_rd_en = acc_read || ro_rd_grant;
    wire [ADDR_W-1:0] ram_rd_addr = acc_read ? read_addr : {ro_rd_lane, ro_rd_group};
    wire [`LG_LANE_DATA_W-1:0] ram_rd_data;

    lg_ram_1r1w #(
        .WIDTH (`LG_LANE_DATA_W),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W),
        .GROUPS(2)
    ) u_acc_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_mask(ram_wr_mask),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data)
    );

    // Lane datapath
    generate
        for (g = 0; g < `LG_LANES; g = g + 1) begin : g_lane
            localparam HALF = (g >= `LG_LANES / 2) ? 1 : 0;
            lg_reduce_lane u_lane (
                .clk          (clk),
                .rst_n        (rst_n),
                .in_valid     (in_op),
                .in_value     (cv_data[g*32+:32]),
                .in_weight    (in_weight),
                .acc_max      (operand_fields[F_MAX]),
                .acc_first    (operand_fields[F_FIRST]),
                .acc_from_sum (from_sum[HALF]),
                .acc_from_hold(from_hold[HALF]),
                .acc_ram      (ram_rd_data[g*32+:32]),
                .wr_max       (max_write),
                .wr_data      (ram_wr_data[g*32+:32])
            );
        end
    endgenerate

    // Chunks of each lane still in the stages up to the sum write
    reg [LANES-1:0] lane_in_pipe;
    always @(*) begin : p_lane_in_pipe
        integer s;

        lane_in_pipe = {LANES{1'b0}};
        for (s = 1; s <= STAGE_SUM_WRITE; s = s + 1) begin
            if (stage_valid_reg[s]) begin
                lane_in_pipe[stage_reg[s][F_W-1:F_LANE]] = 1'b1;
            end
        end
    end

    // Busy (lane, group, half) for delivery. The register holds what stages 1
    // to 3 will hold in the next cycle, so acc_busy leaves a flop and the
    // input stall never reaches the delivery choice in lg_assemble.
    localparam BUSY_W = `LG_NUM_LANES * `LG_NUM_GROUPS * 2;

    reg [BUSY_W-1:0] busy_reg;
    reg [BUSY_W-1:0] busy_next;

    always @(*) begin : p_busy
        integer s;

        busy_next = {BUSY_W{1'b0}};
        if (in_op) begin
            busy_next[{in_fields[F_W-1:F_GROUP], 1'b0}] = in_fields[F_LO];
            busy_next[{in_fields[F_W-1:F_GROUP], 1'b1}] = in_fields[F_HI];
        end
        for (s = 1; s < STAGE_OPERAND; s = s + 1) begin
            if (stage_valid_reg[s]) begin
                busy_next[{
                    stage_reg[s][F_W-1:F_GROUP], 1'b0
                }] = busy_next[{stage_reg[s][F_W-1:F_GROUP], 1'b0}] | stage_reg[s][F_LO];
                busy_next[{
                    stage_reg[s][F_W-1:F_GROUP], 1'b1
                }] = busy_next[{stage_reg[s][F_W-1:F_GROUP], 1'b1}] | stage_reg[s][F_HI];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= {BUSY_W{1'b0}};
        end else begin
            busy_reg <= busy_next;
        end
    end

    // MEAN reciprocal, one lane at a time
    reg recip_active_reg;
    reg [`LG_LANE_W-1:0] recip_lane_reg;
    wire recip_busy;
    wire [     LANES-1:0] recip_request = (recip_active_reg || recip_busy) ? {LANES{1'b0}} :
                                                                            recip_need_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    // The grant index is enough
    wire [LANES-1:0] recip_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`LG_LANE_W-1:0] recip_grant_lane;
    wire recip_grant_valid;
    wire recip_done;
    wire [31:0] recip_value;

    lg_rr_arb #(
        .N    (LANES),
        .IDX_W(`LG_LANE_W)
    ) u_recip_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (recip_request),
        .advance    (recip_grant_valid),
        .grant      (recip_grant),
        .grant_index(recip_grant_lane),
        .grant_valid(recip_grant_valid)
    );

    lg_fp_recip u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (recip_grant_valid),
        .in_count (lane_count_reg[recip_grant_lane]),
        .busy     (recip_busy),
        .done     (recip_done),
        .out_recip(recip_value)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            recip_active_reg <= 1'b0;
            recip_lane_reg   <= {`LG_LANE_W{1'b0}};
        end else if (recip_grant_valid) begin
            recip_active_reg <= 1'b1;
            recip_lane_reg   <= recip_grant_lane;
        end else if (recip_done) begin
            recip_active_reg <= 1'b0;
        end
    end

    // Readout
    wire                       ro_take = ro_req_valid && ro_req_ready;
    wire                       free_valid;
    wire [     `LG_LANE_W-1:0] free_lane;
    reg  [          LANES-1:0] lane_empty;
    reg  [          LANES-1:0] lane_mean;
    reg  [       LANES*32-1:0] lane_recip;
    reg  [LANES*`LG_DIM_W-1:0] lane_dim;

    always @(*) begin : p_lane_flags
        integer l;

        for (l = 0; l < LANES; l = l + 1) begin
            lane_empty[l]                    = (lane_count_reg[l] == {`LG_BAGLEN_W{1'b0}});
            lane_mean[l]                     = (lane_pool_reg[l] == `LG_POOL_MEAN);
            lane_recip[l*32+:32]             = lane_recip_reg[l];
            lane_dim[l*`LG_DIM_W+:`LG_DIM_W] = lane_dim_reg[l];
        end
    end

    lg_reduce_readout u_readout (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (ro_req_valid),
        .req_ready  (ro_req_ready),
        .req_lane   (ro_req_lane),
        .req_discard(ro_req_discard),
        .lane_empty (lane_empty),
        .lane_mean  (lane_mean),
        .lane_recip (lane_recip),
        .lane_dim   (lane_dim),
        .rd_want    (ro_rd_want),
        .rd_grant   (ro_rd_grant),
        .rd_lane    (ro_rd_lane),
        .rd_group   (ro_rd_group),
        .rd_data    (ram_rd_data),
        .free_valid (free_valid),
        .free_lane  (free_lane),
        .ro_valid   (ro_valid),
        .ro_ready   (ro_ready),
        .ro_lane    (ro_lane),
        .ro_group   (ro_group),
        .ro_data    (ro_data),
        .ro_mask    (ro_mask),
        .ro_last    (ro_last)
    );

    // Lane control
    wire lane_reading = !ro_req_ready;
    wire close_mean = (in_pool == `LG_POOL_MEAN) && (cv_cause == `LG_EC_NONE);

    always @(posedge clk) begin : p_lane_control
        integer l;

        if (!rst_n) begin
            lane_active_reg  <= {LANES{1'b0}};
            lane_drop_reg    <= {LANES{1'b0}};
            lane_closing_reg <= {LANES{1'b0}};
            lane_done_reg    <= {LANES{1'b0}};
            recip_need_reg   <= {LANES{1'b0}};
            for (l = 0; l < LANES; l = l + 1) begin
                lane_count_reg[l] <= {`LG_BAGLEN_W{1'b0}};
                lane_cause_reg[l] <= `LG_EC_NONE;
                lane_resp_reg[l]  <= 2'b00;
                lane_pos_reg[l]   <= {`LG_POS_W{1'b0}};
            end
        end else begin
            // Close once every chunk is written back and the reciprocal is in
            for (l = 0; l < LANES; l = l + 1) begin
                if (lane_closing_reg[l] && !lane_in_pipe[l] && !recip_need_reg[l]) begin
                    lane_closing_reg[l] <= 1'b0;
                    lane_done_reg[l]    <= 1'b1;
                end
            end

            if (recip_done) begin
                recip_need_reg[recip_lane_reg] <= 1'b0;
            end

            if (in_close) begin
                lane_closing_reg[cv_lane] <= 1'b1;
                lane_count_reg[cv_lane]   <= cv_count;
                lane_cause_reg[cv_lane]   <= cv_cause;
                lane_resp_reg[cv_lane]    <= cv_resp;
                lane_pos_reg[cv_lane]     <= cv_pos;
                recip_need_reg[cv_lane]   <= close_mean && (cv_count > 1);
            end

            // Abort ends the queue's open bags once their chunks drain. The
            // lane in readout is active with lane_done already cleared, and
            // its result has started to leave, so it must be skipped.
            if (abort_valid) begin
                for (l = 0; l < LANES; l = l + 1) begin
                    if (lane_active_reg[l] && !lane_drop_reg[l] && !lane_closing_reg[l] &&
                        !lane_done_reg[l] && !(lane_reading && (ro_lane == l[`LG_LANE_W-1:0])) &&
                        abort_mask[lane_job_reg[l][JOB_W-1:1]]) begin
                        lane_drop_reg[l]    <= 1'b1;
                        lane_closing_reg[l] <= 1'b1;
                        lane_count_reg[l]   <= {`LG_BAGLEN_W{1'b0}};
                        lane_cause_reg[l]   <= `LG_EC_ABORTED;
                        lane_resp_reg[l]    <= 2'b00;
                        lane_pos_reg[l]     <= {`LG_POS_W{1'b0}};
                        recip_need_reg[l]   <= 1'b0;
                    end
                end
            end

            if (ro_take) begin
                lane_done_reg[ro_req_lane] <= 1'b0;
            end

            if (free_valid) begin
                lane_active_reg[free_lane] <= 1'b0;
                lane_drop_reg[free_lane]   <= 1'b0;
            end

            if (frm_valid) begin
                lane_active_reg[frm_lane]  <= 1'b1;
                lane_drop_reg[frm_lane]    <= 1'b0;
                lane_closing_reg[frm_lane] <= 1'b0;
                lane_done_reg[frm_lane]    <= 1'b0;
                recip_need_reg[frm_lane]   <= 1'b0;
            end
        end
    end

    // Job contexts, read once per bag at framing
    wire [`LG_XR_W-1:0] frm_ctx;

    lg_job_ctx #(
        .WIDTH   (`LG_XR_W),
        .READS   (1),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_job_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (jctx_info),
        .rd_valid (frm_valid),
        .rd_job   (frm_job),
        .rd_data  (frm_ctx)
    );

    // Lane fields from the job context and the reciprocal
    always @(posedge clk) begin
        if (frm_valid) begin
            lane_job_reg[frm_lane]  <= frm_job;
            lane_pool_reg[frm_lane] <= frm_ctx[`LG_XR_POOL+:2];
            lane_dim_reg[frm_lane]  <= frm_ctx[`LG_XR_TBL_DIM+:`LG_DIM_W];
        end
        if (in_close && (cv_count == {{(`LG_BAGLEN_W - 1) {1'b0}}, 1'b1})) begin
            lane_recip_reg[cv_lane] <= FP_ONE;
        end
        if (recip_done) begin
            lane_recip_reg[recip_lane_reg] <= recip_value;
        end
    end

    // Outputs
    reg [ `LG_NUM_QUEUES-1:0] queue_busy;
    reg [ LANES*`LG_EC_W-1:0] cause_flat;
    reg [        LANES*2-1:0] resp_flat;
    reg [LANES*`LG_POS_W-1:0] pos_flat;

    always @(*) begin : p_outputs
        integer l;

        queue_busy = {`LG_NUM_QUEUES{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
            if (lane_active_reg[l]) begin
                queue_busy[lane_job_reg[l][JOB_W-1:1]] = 1'b1;
            end
            cause_flat[l*`LG_EC_W+:`LG_EC_W] = lane_cause_reg[l];
            resp_flat[l*2+:2]                = lane_resp_reg[l];
            pos_flat[l*`LG_POS_W+:`LG_POS_W] = lane_pos_reg[l];
        end
    end

    assign reduce_q_busy = queue_busy;
    assign acc_busy      = busy_reg;
    assign lane_done     = lane_done_reg;
    assign lane_cause    = cause_flat;
    assign lane_resp     = resp_flat;
    assign lane_pos      = pos_flat;

endmodule
