`include "lg_defines.vh"

// Takes finished bags from the lanes of lg_reduce one at a time and sends
// each as a result write, a stream packet or an error record, the bags of
// aborted queues first. Results and update writes go through the beat buffer
// of lg_output_write, and error and completion records pass them between
// sub-bursts. Stream bags of one job leave in bag order, a lane waiting until
// the job's next-bag count reaches its bag.
module lg_output #(
    parameter NUM_JOBS = `LG_NUM_JOBS,
    parameter JOB_W    = `LG_JOB_W
) (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire                               m_axi_wr_awvalid,
    input  wire                               m_axi_wr_awready,
    output wire [            `LG_WR_ID_W-1:0] m_axi_wr_awid,
    output wire [             `LG_ADDR_W-1:0] m_axi_wr_awaddr,
    output wire [                        7:0] m_axi_wr_awlen,
    output wire [                        2:0] m_axi_wr_awsize,
    output wire [                        1:0] m_axi_wr_awburst,
    output wire [                        3:0] m_axi_wr_awcache,
    output wire [                        2:0] m_axi_wr_awprot,
    output wire                               m_axi_wr_wvalid,
    input  wire                               m_axi_wr_wready,
    output wire [             `LG_DATA_W-1:0] m_axi_wr_wdata,
    output wire [             `LG_STRB_W-1:0] m_axi_wr_wstrb,
    output wire                               m_axi_wr_wlast,
    input  wire                               m_axi_wr_bvalid,
    output wire                               m_axi_wr_bready,
    input  wire [            `LG_WR_ID_W-1:0] m_axi_wr_bid,
    input  wire [                        1:0] m_axi_wr_bresp,
    output wire                               m_axis_tvalid,
    input  wire                               m_axis_tready,
    output wire [             `LG_DATA_W-1:0] m_axis_tdata,
    output wire [             `LG_STRB_W-1:0] m_axis_tkeep,
    output wire                               m_axis_tlast,
    output wire [            `LG_TUSER_W-1:0] m_axis_tuser,
    input  wire                               abort_valid,
    input  wire [         `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [         `LG_NUM_QUEUES-1:0] output_q_busy,
    input  wire                               jctx_valid,
    input  wire [                  JOB_W-1:0] jctx_job,
    input  wire [               `LG_XO_W-1:0] jctx_info,
    input  wire [               NUM_JOBS-1:0] job_valid,
    output wire                               bag_done_valid,
    output wire [                  JOB_W-1:0] bag_done_job,
    output wire                               bag_done_err,
    input  wire                               cmp_valid,
    output wire                               cmp_ready,
    input  wire [            `LG_QUEUE_W-1:0] cmp_queue,
    input  wire [             `LG_ADDR_W-1:0] cmp_addr,
    input  wire [               `LG_CR_W-1:0] cmp_data,
    output wire                               cmp_done_valid,
    output wire [            `LG_QUEUE_W-1:0] cmp_done_queue,
    output wire [                        1:0] cmp_done_resp,
    input  wire                               frm_valid,
    input  wire [             `LG_LANE_W-1:0] frm_lane,
    input  wire [                  JOB_W-1:0] frm_job,
    input  wire [              `LG_BAG_W-1:0] frm_bag,
    output wire                               lane_free_valid,
    output wire [             `LG_LANE_W-1:0] lane_free_lane,
    input  wire [          `LG_NUM_LANES-1:0] lane_done,
    input  wire [ `LG_NUM_LANES*`LG_EC_W-1:0] lane_cause,
    input  wire [        `LG_NUM_LANES*2-1:0] lane_resp,
    input  wire [`LG_NUM_LANES*`LG_POS_W-1:0] lane_pos,
    output wire                               ro_req_valid,
    input  wire                               ro_req_ready,
    output wire [             `LG_LANE_W-1:0] ro_req_lane,
    output wire                               ro_req_discard,
    input  wire                               ro_valid,
    output wire                               ro_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Groups arrive in order for the lane that was asked for
    input  wire [             `LG_LANE_W-1:0] ro_lane,
    input  wire [            `LG_GROUP_W-1:0] ro_group,
    input  wire [              `LG_LANES-1:0] ro_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `LG_LANE_DATA_W-1:0] ro_data,
    input  wire                               ro_last,
    input  wire                               uw_valid,
    output wire                               uw_ready,
    input  wire [             `LG_ADDR_W-1:0] uw_addr,
    input  wire [            `LG_BEATS_W-1:0] uw_beats,
    input  wire [             `LG_DATA_W-1:0] uw_data,
    input  wire [             `LG_STRB_W-1:0] uw_strb,
    input  wire                               uw_last,
    output wire                               uw_done_valid,
    output wire [                        1:0] uw_done_resp,
    input  wire                               ue_valid,
    output wire                               ue_ready,
    input  wire [                  JOB_W-1:0] ue_job,
    input  wire [              `LG_POS_W-1:0] ue_pos,
    input  wire [               `LG_EC_W-1:0] ue_cause,
    input  wire [                        1:0] ue_resp,
    output wire                               ue_done_valid,
    output wire [                        1:0] ue_done_resp
);

    localparam LANES = `LG_NUM_LANES;
    localparam JOBS = NUM_JOBS;
    localparam QUEUES = `LG_NUM_QUEUES;
    localparam S_W = `LG_DATA_W + `LG_STRB_W + 1 + `LG_TUSER_W;
    localparam STREAM_DEPTH = 64;
    localparam ROOM_W = 7;

    // Result engine states
    localparam ENG_W = 3;
    localparam [ENG_W-1:0] ENG_IDLE = 3'd0;
    localparam [ENG_W-1:0] ENG_SETUP = 3'd1;
    localparam [ENG_W-1:0] ENG_PLAN = 3'd2;
    localparam [ENG_W-1:0] ENG_ERROR = 3'd3;
    localparam [ENG_W-1:0] ENG_GRANT = 3'd4;
    localparam [ENG_W-1:0] ENG_ADDR = 3'd5;
    localparam [ENG_W-1:0] ENG_REQ = 3'd6;
    localparam [ENG_W-1:0] ENG_DATA = 3'd7;


    // Lane table
    reg  [         LANES-1:0] lane_busy_reg;
    reg  [         LANES-1:0] lane_addr_ok_reg;
    reg  [         LANES-1:0] lane_abort_reg;
    reg  [         LANES-1:0] lane_stream_reg;
    reg  [         LANES-1:0] turn_reg;
    reg  [         JOB_W-1:0] lane_job_reg     [0:LANES-1];
    reg  [     `LG_BAG_W-1:0] lane_bag_reg     [0:LANES-1];
    reg  [    `LG_ADDR_W-1:0] lane_addr_reg    [0:LANES-1];
    reg  [        ROOM_W-1:0] lane_beats_reg   [0:LANES-1];
    wire [JOBS*`LG_BAG_W-1:0] next_bag;

    // Job context, read at framing, at engine setup and by the record former
    localparam CTX_READS = 3;

    wire [      CTX_READS-1:0] ctx_rd_valid;
    wire [CTX_READS*JOB_W-1:0] ctx_rd_job;
    /* verilator lint_off UNUSEDSIGNAL */
    // Each read port uses only the fields its step needs
    wire [       `LG_XO_W-1:0] frm_ctx;
    wire [       `LG_XO_W-1:0] setup_ctx;
    wire [       `LG_XO_W-1:0] rec_ctx;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                       rec_ctx_valid;
    wire [          JOB_W-1:0] rec_ctx_job;

    wire                       addr_valid;
    wire [     `LG_LANE_W-1:0] addr_lane;
    wire [     `LG_ADDR_W-1:0] addr_value;

    lg_output_addr u_addr (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (frm_valid),
        .in_lane  (frm_lane),
        .in_bag   (frm_bag),
        .in_stride(frm_ctx[`LG_XO_OUT_STRIDE+:32]),
        .in_base  (frm_ctx[`LG_XO_OUT_BASE+:`LG_ADDR_W]),
        .out_valid(addr_valid),
        .out_lane (addr_lane),
        .out_addr (addr_value)
    );

    // Packet length of a framed bag in beats
    wire [  `LG_DIM_W-1:0] frm_dim = frm_ctx[`LG_XO_TBL_DIM+:`LG_DIM_W];
    wire                   frm_bf16 = frm_ctx[`LG_XO_OUT_BF16];
    wire [           12:0] frm_bytes = frm_bf16 ? {1'b0, frm_dim, 1'b0} : {frm_dim, 2'b00};
    wire [     ROOM_W-1:0] frm_beats = frm_bytes[12:6] + {6'd0, |frm_bytes[5:0]};

    // Result engine registers
    reg  [      ENG_W-1:0] eng_state_reg;
    reg  [ `LG_LANE_W-1:0] eng_lane_reg;
    reg  [      JOB_W-1:0] eng_job_reg;
    reg  [  `LG_BAG_W-1:0] eng_bag_reg;
    reg  [ `LG_ADDR_W-1:0] eng_addr_reg;
    reg  [   `LG_EC_W-1:0] eng_cause_reg;
    reg  [            1:0] eng_resp_reg;
    reg  [  `LG_POS_W-1:0] eng_pos_reg;
    reg  [           31:0] eng_tag_reg;
    reg  [  `LG_DIM_W-1:0] eng_dim_reg;
    reg                    eng_bf16_reg;
    reg                    eng_stream_reg;
    reg  [           12:0] eng_bytes_reg;
    reg  [            6:0] eng_beats_reg;
    reg  [            6:0] eng_first_reg;
    reg                    eng_split_reg;
    reg                    eng_second_reg;
    wire [`LG_QUEUE_W-1:0] eng_queue = eng_job_reg[JOB_W-1:1];

    // Context read ports
    wire                   setup = (eng_state_reg == ENG_SETUP);

    assign ctx_rd_valid = {rec_ctx_valid, setup, frm_valid};
    assign ctx_rd_job   = {rec_ctx_job, lane_job_reg[eng_lane_reg], frm_job};

    lg_job_ctx #(
        .WIDTH   (`LG_XO_W),
        .READS   (CTX_READS),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (jctx_info),
        .rd_valid (ctx_rd_valid),
        .rd_job   (ctx_rd_job),
        .rd_data  ({rec_ctx, setup_ctx, frm_ctx})
    );

    // Stream buffer room. A stream bag that will send a packet reserves its
    // beats when it is picked, and each beat taken by the sink gives one back.
    reg  [ROOM_W-1:0] stream_used_reg;
    wire [ROOM_W-1:0] stream_room = STREAM_DEPTH[ROOM_W-1:0] - stream_used_reg;
    reg  [ LANES-1:0] stream_fits;
    reg  [ LANES-1:0] lane_packet;

    always @(*) begin : p_stream_fits
        integer l;

        for (l = 0; l < LANES; l = l + 1) begin
            lane_packet[l] = lane_stream_reg[l] && !lane_abort_reg[l] &&
                (lane_cause[l*`LG_EC_W+:`LG_EC_W] == `LG_EC_NONE);
            stream_fits[l] = !lane_packet[l] || (lane_beats_reg[l] <= stream_room);
        end
    end

    // Dispatch of finished lanes. The bags of aborted queues go first, each
    // in a few cycles as an error record, so an abort waits for at most the
    // one result the engine has started, never for a round of other lanes.
    wire [         LANES-1:0] eligible = lane_done & lane_busy_reg & lane_addr_ok_reg &
                                         (~lane_stream_reg | turn_reg) & stream_fits;
    wire [LANES-1:0] eligible_aborted = eligible & lane_abort_reg;
    wire [LANES-1:0] pick_request = (|eligible_aborted) ? eligible_aborted : eligible;
    /* verilator lint_off UNUSEDSIGNAL */
    // The index form of the grant is enough
    wire [LANES-1:0] pick_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`LG_LANE_W-1:0] pick_lane;
    wire pick_valid;
    wire pick = (eng_state_reg == ENG_IDLE) && pick_valid;

    lg_rr_arb #(
        .N    (LANES),
        .IDX_W(`LG_LANE_W)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (pick_request),
        .advance    (pick),
        .grant      (pick_grant),
        .grant_index(pick_lane),
        .grant_valid(pick_valid)
    );

    // Jobs of aborting queues, from the abort until the slot is freed
    reg [JOBS-1:0] job_aborting_reg;

    always @(posedge clk) begin : p_job_aborting
        integer j;

        if (!rst_n) begin
            job_aborting_reg <= {JOBS{1'b0}};
        end else begin
            for (j = 0; j < JOBS; j = j + 1) begin
                if (abort_valid && abort_mask[j>>1]) begin
                    job_aborting_reg[j] <= 1'b1;
                end else if (!job_valid[j]) begin
                    job_aborting_reg[j] <= 1'b0;
                end
            end
        end
    end

    // Error slot toward the record former
    reg                   slot_valid_reg;
    reg  [     JOB_W-1:0] slot_job_reg;
    reg  [ `LG_BAG_W-1:0] slot_bag_reg;
    reg  [  `LG_EC_W-1:0] slot_cause_reg;
    reg  [           1:0] slot_resp_reg;
    reg  [ `LG_POS_W-1:0] slot_pos_reg;
    wire                  slot_ready;

    // Readout request and packing
    wire                  ro_req_take = ro_req_valid && ro_req_ready;
    wire                  pack_ro_ready;
    wire                  beat_valid;
    wire                  beat_ready;
    wire [`LG_DATA_W-1:0] beat_data;
    wire [`LG_STRB_W-1:0] beat_strb;
    wire [           6:0] beat_index;
    wire                  beat_final;
    wire                  beat_push = beat_valid && beat_ready;
    wire                  result_done = (eng_state_reg == ENG_DATA) && beat_push && beat_final;
    wire                  error_done = (eng_state_reg == ENG_ERROR) && ro_req_take;

    lg_output_pack u_pack (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       ((eng_state_reg == ENG_REQ) && ro_req_take),
        .start_offset(eng_stream_reg ? 6'd0 : eng_addr_reg[5:0]),
        .start_bytes (eng_bytes_reg),
        .start_beats (eng_beats_reg),
        .start_bf16  (eng_bf16_reg),
        .ro_valid    (ro_valid),
        .ro_ready    (pack_ro_ready),
        .ro_data     (ro_data),
        .beat_valid  (beat_valid),
        .beat_ready  (beat_ready),
        .beat_data   (beat_data),
        .beat_strb   (beat_strb),
        .beat_index  (beat_index),
        .beat_final  (beat_final)
    );

    assign ro_req_valid   = ((eng_state_reg == ENG_ERROR) && !slot_valid_reg) ||
                            (eng_state_reg == ENG_REQ);
    assign ro_req_lane = eng_lane_reg;
    assign ro_req_discard = (eng_state_reg == ENG_ERROR);
    assign ro_ready = pack_ro_ready;

    // Plan of the result's bursts
    wire [12:0] plan_bytes = eng_bf16_reg ? {1'b0, eng_dim_reg, 1'b0} : {eng_dim_reg, 2'b00};
    wire [5:0] plan_offset = eng_stream_reg ? 6'd0 : eng_addr_reg[5:0];
    wire [12:0] plan_end = {7'd0, plan_offset} + plan_bytes;
    wire [6:0] plan_beats = plan_end[12:6] + {6'd0, |plan_end[5:0]};
    wire [6:0] page_beats = 7'd64 - {1'b0, eng_addr_reg[11:6]};
    wire plan_split = !eng_stream_reg && (plan_beats > page_beats);

    // Write port
    wire result_grant;
    wire result_aw_push;
    wire result_w_ready;
    wire cmp_push;
    wire b_valid;
    wire b_ready;
    wire [`LG_WR_ID_W-1:0] b_id;
    wire [1:0] b_resp;

    // Response bookkeeping
    wire result_room;
    wire record_room;
    wire cmp_room;
    wire werr_valid;
    wire werr_ready;
    wire [JOB_W-1:0] werr_job;
    wire [`LG_BAG_W-1:0] werr_bag;
    wire [1:0] werr_resp;
    wire [`LG_NUM_QUEUES-1:0] pend_q_busy;

    // Error record former
    wire record_push;
    wire rec_busy;
    wire rec_valid;
    wire [JOB_W-1:0] rec_job;
    wire [`LG_ADDR_W-1:0] rec_addr;
    wire [`LG_ER_W-1:0] rec_data;
    wire rec_update;

    lg_output_rec #(
        .JOB_W(JOB_W)
    ) u_rec (
        .clk         (clk),
        .rst_n       (rst_n),
        .ctx_valid   (rec_ctx_valid),
        .ctx_job     (rec_ctx_job),
        .ctx_err_base(rec_ctx[`LG_XO_ERR_BASE+:`LG_ADDR_W]),
        .ctx_tag     (rec_ctx[`LG_XO_TAG+:32]),
        .slot_valid  (slot_valid_reg),
        .slot_ready  (slot_ready),
        .slot_job    (slot_job_reg),
        .slot_bag    (slot_bag_reg),
        .slot_cause  (slot_cause_reg),
        .slot_resp   (slot_resp_reg),
        .slot_pos    (slot_pos_reg),
        .slot_abort  (job_aborting_reg[slot_job_reg]),
        .werr_valid  (werr_valid),
        .werr_ready  (werr_ready),
        .werr_job    (werr_job),
        .werr_bag    (werr_bag),
        .werr_resp   (werr_resp),
        .werr_abort  (job_aborting_reg[werr_job]),
        .ue_valid    (ue_valid),
        .ue_ready    (ue_ready),
        .ue_job      (ue_job),
        .ue_pos      (ue_pos),
        .ue_cause    (ue_cause),
        .ue_resp     (ue_resp),
        .ue_abort    (job_aborting_reg[ue_job]),
        .rec_busy    (rec_busy),
        .rec_valid   (rec_valid),
        .rec_ready   (record_push),
        .rec_job     (rec_job),
        .rec_addr    (rec_addr),
        .rec_data    (rec_data),
        .rec_update  (rec_update)
    );

    // No sub-burst starts while a record of an aborting queue is on its way,
    // from a lane the engine can pick next to the record former's output
    wire lane_hold = (|eligible_aborted) &&
                     ((eng_state_reg == ENG_IDLE) || (eng_state_reg == ENG_GRANT));
    wire engine_hold = ((eng_state_reg == ENG_SETUP) && lane_abort_reg[eng_lane_reg]) ||
                       (((eng_state_reg == ENG_PLAN) || (eng_state_reg == ENG_ERROR)) &&
                        (eng_cause_reg != `LG_EC_NONE) && job_aborting_reg[eng_job_reg]);
    wire record_hold = (rec_busy && job_aborting_reg[rec_job]) ||
                       (slot_valid_reg && job_aborting_reg[slot_job_reg]) ||
                       (werr_valid && job_aborting_reg[werr_job]) ||
                       (ue_valid && job_aborting_reg[ue_job]);
    wire abort_hold = lane_hold || engine_hold || record_hold;

    wire [`LG_ADDR_W-1:0] result_aw_addr = eng_second_reg ?
                                           {eng_addr_reg[`LG_ADDR_W-1:12] + 1'b1, 12'd0} :
                                           {eng_addr_reg[`LG_ADDR_W-1:6], 6'd0};
    wire [6:0] result_aw_beats = eng_second_reg ? (eng_beats_reg - eng_first_reg) : eng_first_reg;
    wire result_wlast = beat_final || (eng_split_reg && (beat_index == eng_first_reg - 1'b1));

    lg_output_write u_write (
        .clk             (clk),
        .rst_n           (rst_n),
        .m_axi_wr_awvalid(m_axi_wr_awvalid),
        .m_axi_wr_awready(m_axi_wr_awready),
        .m_axi_wr_awid   (m_axi_wr_awid),
        .m_axi_wr_awaddr (m_axi_wr_awaddr),
        .m_axi_wr_awlen  (m_axi_wr_awlen),
        .m_axi_wr_awsize (m_axi_wr_awsize),
        .m_axi_wr_awburst(m_axi_wr_awburst),
        .m_axi_wr_awcache(m_axi_wr_awcache),
        .m_axi_wr_awprot (m_axi_wr_awprot),
        .m_axi_wr_wvalid (m_axi_wr_wvalid),
        .m_axi_wr_wready (m_axi_wr_wready),
        .m_axi_wr_wdata  (m_axi_wr_wdata),
        .m_axi_wr_wstrb  (m_axi_wr_wstrb),
        .m_axi_wr_wlast  (m_axi_wr_wlast),
        .m_axi_wr_bvalid (m_axi_wr_bvalid),
        .m_axi_wr_bready (m_axi_wr_bready),
        .m_axi_wr_bid    (m_axi_wr_bid),
        .m_axi_wr_bresp  (m_axi_wr_bresp),
        .b_valid         (b_valid),
        .b_ready         (b_ready),
        .b_id            (b_id),
        .b_resp          (b_resp),
        .abort_hold      (abort_hold),
        .result_request  ((eng_state_reg == ENG_GRANT) && result_room),
        .result_grant    (result_grant),
        .result_aw_valid (eng_state_reg == ENG_ADDR),
        .result_aw_push  (result_aw_push),
        .result_aw_addr  (result_aw_addr),
        .result_aw_beats (result_aw_beats),
        .result_w_valid  ((eng_state_reg == ENG_DATA) && !eng_stream_reg && beat_valid),
        .result_w_ready  (result_w_ready),
        .result_w_data   (beat_data),
        .result_w_strb   (beat_strb),
        .result_w_last   (result_wlast),
        .result_done     (result_done),
        .record_request  (rec_valid && record_room),
        .record_push     (record_push),
        .record_addr     (rec_addr),
        .cmp_addr        (cmp_addr),
        .uw_addr         (uw_addr),
        .record_data     (rec_data),
        .cmp_request     (cmp_valid && cmp_room),
        .cmp_push        (cmp_push),
        .cmp_data        (cmp_data),
        .uw_valid        (uw_valid),
        .uw_ready        (uw_ready),
        .uw_beats        (uw_beats),
        .uw_data         (uw_data),
        .uw_strb         (uw_strb),
        .uw_last         (uw_last)
    );

    // Stream packet buffer
    wire                   s_in_ready;
    wire                   s_in_valid = (eng_state_reg == ENG_DATA) && eng_stream_reg && beat_valid;
    wire [`LG_TUSER_W-1:0] s_user = {eng_bag_reg, eng_tag_reg, 4'd0, eng_queue};
    wire                   s_out_valid;
    wire [        S_W-1:0] s_out;

    lg_output_stream #(
        .WIDTH (S_W),
        .DEPTH (STREAM_DEPTH),
        .ADDR_W(6)
    ) u_stream (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_in_valid),
        .s_ready(s_in_ready),
        .s_data ({beat_data, beat_strb, beat_final, s_user}),
        .m_valid(s_out_valid),
        .m_ready(m_axis_tready),
        .m_data (s_out)
    );

    assign beat_ready = (eng_state_reg == ENG_DATA) &&
                        (eng_stream_reg ? s_in_ready : result_w_ready);

    // A stream bag ends when its last beat is in the buffer, so an abort
    // never waits for the sink
    wire              s_last_push = s_in_valid && s_in_ready && beat_final;
    wire              s_beat_take = s_out_valid && m_axis_tready;

    reg  [ROOM_W-1:0] eng_reserved_reg;
    wire              reserve = pick && lane_packet[pick_lane];
    wire              unreserve = error_done && (eng_reserved_reg != {ROOM_W{1'b0}});

    always @(posedge clk) begin
        if (!rst_n) begin
            stream_used_reg  <= {ROOM_W{1'b0}};
            eng_reserved_reg <= {ROOM_W{1'b0}};
        end else begin
            stream_used_reg <= stream_used_reg
                               + (reserve ? lane_beats_reg[pick_lane] : {ROOM_W{1'b0}})
                               - (unreserve ? eng_reserved_reg : {ROOM_W{1'b0}})
                               - {{(ROOM_W - 1) {1'b0}}, s_beat_take};
            if (pick) begin
                eng_reserved_reg <= reserve ? lane_beats_reg[pick_lane] : {ROOM_W{1'b0}};
            end
        end
    end

    assign cmp_ready = cmp_push;

    // Result engine
    always @(posedge clk) begin
        if (!rst_n) begin
            eng_state_reg  <= ENG_IDLE;
            eng_second_reg <= 1'b0;
        end else begin
            case (eng_state_reg)
                ENG_IDLE: begin
                    if (pick) begin
                        eng_state_reg <= ENG_SETUP;
                    end
                end
                ENG_SETUP: begin
                    eng_state_reg <= ENG_PLAN;
                end
                ENG_PLAN: begin
                    eng_second_reg <= 1'b0;
                    if (eng_cause_reg != `LG_EC_NONE) begin
                        eng_state_reg <= ENG_ERROR;
                    end else if (eng_stream_reg) begin
                        eng_state_reg <= ENG_REQ;
                    end else begin
                        eng_state_reg <= ENG_GRANT;
                    end
                end
                ENG_ERROR: begin
                    if (ro_req_take) begin
                        eng_state_reg <= ENG_IDLE;
                    end
                end
                ENG_GRANT: begin
                    if (result_grant) begin
                        eng_state_reg <= ENG_ADDR;
                    end else if (|eligible_aborted) begin
                        // The result has not started to leave, so it gives
                        // the engine back to the bags of an aborted queue
                        eng_state_reg <= ENG_IDLE;
                    end
                end
                ENG_ADDR: begin
                    if (result_aw_push) begin
                        eng_second_reg <= 1'b1;
                        if (!eng_split_reg || eng_second_reg) begin
                            eng_state_reg <= ENG_REQ;
                        end
                    end
                end
                ENG_REQ: begin
                    if (ro_req_take) begin
                        eng_state_reg <= ENG_DATA;
                    end
                end
                default: begin
                    if (result_done) begin
                        eng_state_reg <= ENG_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (pick) begin
            eng_lane_reg <= pick_lane;
        end
        if (setup) begin
            eng_job_reg    <= lane_job_reg[eng_lane_reg];
            eng_bag_reg    <= lane_bag_reg[eng_lane_reg];
            eng_addr_reg   <= lane_addr_reg[eng_lane_reg];
            eng_stream_reg <= lane_stream_reg[eng_lane_reg];
            eng_tag_reg    <= setup_ctx[`LG_XO_TAG+:32];
            eng_dim_reg    <= setup_ctx[`LG_XO_TBL_DIM+:`LG_DIM_W];
            eng_bf16_reg   <= setup_ctx[`LG_XO_OUT_BF16];
            // A finished bag of an aborted queue that has not started leaves
            // as an ABORTED record.
            if (lane_abort_reg[eng_lane_reg] &&
                (lane_cause[eng_lane_reg*`LG_EC_W+:`LG_EC_W] == `LG_EC_NONE)) begin
                eng_cause_reg <= `LG_EC_ABORTED;
                eng_resp_reg  <= 2'b00;
                eng_pos_reg   <= {`LG_POS_W{1'b0}};
            end else begin
                eng_cause_reg <= lane_cause[eng_lane_reg*`LG_EC_W+:`LG_EC_W];
                eng_resp_reg  <= lane_resp[eng_lane_reg*2+:2];
                eng_pos_reg   <= lane_pos[eng_lane_reg*`LG_POS_W+:`LG_POS_W];
            end
        end
        if (eng_state_reg == ENG_PLAN) begin
            eng_bytes_reg <= plan_bytes;
            eng_beats_reg <= plan_beats;
            eng_first_reg <= plan_split ? page_beats : plan_beats;
            eng_split_reg <= plan_split;
        end
    end

    // Error slot
    always @(posedge clk) begin
        if (!rst_n) begin
            slot_valid_reg <= 1'b0;
        end else if (error_done) begin
            slot_valid_reg <= 1'b1;
        end else if (slot_ready) begin
            slot_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (error_done) begin
            slot_job_reg   <= eng_job_reg;
            slot_bag_reg   <= eng_bag_reg;
            slot_cause_reg <= eng_cause_reg;
            slot_resp_reg  <= eng_resp_reg;
            slot_pos_reg   <= eng_pos_reg;
        end
    end

    // Lane free once the result is read out or discarded
    reg                   lane_free_valid_reg;
    reg  [`LG_LANE_W-1:0] lane_free_lane_reg;
    wire                  free_now = error_done || (ro_valid && pack_ro_ready && ro_last);

    always @(posedge clk) begin
        if (!rst_n) begin
            lane_free_valid_reg <= 1'b0;
            lane_free_lane_reg  <= {`LG_LANE_W{1'b0}};
        end else begin
            lane_free_valid_reg <= free_now;
            lane_free_lane_reg  <= eng_lane_reg;
        end
    end

    // Stream order advances on each bag of a stream job
    wire stream_advance = eng_stream_reg && (error_done || result_done);

    // Lane table updates
    always @(posedge clk) begin : p_lane_table
        integer l;

        if (!rst_n) begin
            lane_busy_reg    <= {LANES{1'b0}};
            lane_addr_ok_reg <= {LANES{1'b0}};
            lane_abort_reg   <= {LANES{1'b0}};
            lane_stream_reg  <= {LANES{1'b0}};
            turn_reg         <= {LANES{1'b0}};
        end else begin
            for (l = 0; l < LANES; l = l + 1) begin
                turn_reg[l] <= (next_bag[lane_job_reg[l]*`LG_BAG_W+:`LG_BAG_W] == lane_bag_reg[l]);
                if (abort_valid && lane_busy_reg[l] && abort_mask[lane_job_reg[l][JOB_W-1:1]]) begin
                    lane_abort_reg[l] <= 1'b1;
                end
            end
            if (addr_valid) begin
                lane_addr_ok_reg[addr_lane] <= 1'b1;
            end
            if (lane_free_valid_reg) begin
                lane_busy_reg[lane_free_lane_reg] <= 1'b0;
            end
            if (frm_valid) begin
                lane_busy_reg[frm_lane]    <= 1'b1;
                lane_addr_ok_reg[frm_lane] <= 1'b0;
                lane_abort_reg[frm_lane]   <= 1'b0;
                lane_stream_reg[frm_lane]  <= frm_ctx[`LG_XO_OUT_STREAM];
                turn_reg[frm_lane]         <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (frm_valid) begin
            lane_job_reg[frm_lane]   <= frm_job;
            lane_bag_reg[frm_lane]   <= frm_bag;
            lane_beats_reg[frm_lane] <= frm_beats;
        end
        if (addr_valid) begin
            lane_addr_reg[addr_lane] <= addr_value;
        end
    end

    // Responses and accounting
    wire work_valid = error_done || ((eng_state_reg == ENG_REQ) && ro_req_take && eng_stream_reg);
    lg_output_resp #(
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_resp (
        .clk             (clk),
        .rst_n           (rst_n),
        .job_valid       (job_valid),
        .result_aw_valid (result_aw_push),
        .result_aw_job   (eng_job_reg),
        .result_aw_bag   (eng_bag_reg),
        .result_aw_last  (!eng_split_reg || eng_second_reg),
        .result_room     (result_room),
        .record_aw_valid (record_push),
        .record_aw_job   (rec_job),
        .record_aw_update(rec_update),
        .record_room     (record_room),
        .cmp_aw_valid    (cmp_push),
        .cmp_aw_queue    (cmp_queue),
        .cmp_room        (cmp_room),
        .work_valid      (work_valid),
        .work_queue      (eng_queue),
        .stream_last     (s_last_push),
        .stream_job      (eng_job_reg),
        .bag_advance     (stream_advance),
        .bag_advance_job (eng_job_reg),
        .m_axi_wr_bvalid (b_valid),
        .m_axi_wr_bready (b_ready),
        .m_axi_wr_bid    (b_id),
        .m_axi_wr_bresp  (b_resp),
        .werr_valid      (werr_valid),
        .werr_ready      (werr_ready),
        .werr_job        (werr_job),
        .werr_bag        (werr_bag),
        .werr_resp       (werr_resp),
        .bag_done_valid  (bag_done_valid),
        .bag_done_job    (bag_done_job),
        .bag_done_err    (bag_done_err),
        .cmp_done_valid  (cmp_done_valid),
        .cmp_done_queue  (cmp_done_queue),
        .cmp_done_resp   (cmp_done_resp),
        .uw_done_valid   (uw_done_valid),
        .uw_done_resp    (uw_done_resp),
        .ue_done_valid   (ue_done_valid),
        .ue_done_resp    (ue_done_resp),
        .pend_q_busy     (pend_q_busy),
        .next_bag        (next_bag)
    );

    // Queues holding a lane, the engine or a response
    reg [QUEUES-1:0] queue_busy;

    always @(*) begin : p_queue_busy
        integer l;

        queue_busy = pend_q_busy;
        for (l = 0; l < LANES; l = l + 1) begin
            if (lane_busy_reg[l]) begin
                queue_busy[lane_job_reg[l][JOB_W-1:1]] = 1'b1;
            end
        end
        if (eng_state_reg != ENG_IDLE && eng_state_reg != ENG_SETUP) begin
            queue_busy[eng_queue] = 1'b1;
        end
    end

    // Outputs
    assign m_axis_tvalid   = s_out_valid;
    assign m_axis_tdata    = s_out[S_W-1-:`LG_DATA_W];
    assign m_axis_tkeep    = s_out[`LG_TUSER_W+1+:`LG_STRB_W];
    assign m_axis_tlast    = s_out[`LG_TUSER_W];
    assign m_axis_tuser    = s_out[`LG_TUSER_W-1:0];

    assign output_q_busy   = queue_busy;
    assign lane_free_valid = lane_free_valid_reg;
    assign lane_free_lane  = lane_free_lane_reg;

endmodule
