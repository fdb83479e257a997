`include "lg_defines.vh"

// Delivery pipeline from the windows to lg_convert. A selected slot waits one
// cycle in S1 for its records and then takes its lane's row context, so up to
// eight rows, one per lane, are in delivery at once. Each cycle the issue
// stage picks a lane whose next chunk is clear of acc_busy and of the spacing
// rule and reads the three landing beats that can hold that chunk, and S3
// realigns them. A chunk leaves on dl_* two pipeline advances after issue.
// A ninth context carries update rows, which lg_reduce never sees, so neither
// acc_busy nor the spacing rule applies to it. A lane of an aborted queue
// issues first and sends nothing more to lg_convert. The rest of its row
// leaves as one drop, and while S3 waits for the output register its drops
// give their dd and done straight from the issue stage.
module lg_assemble_deliver #(
    parameter JOB_W = `LG_JOB_W,
    parameter WIN_W = `LG_WIN_W
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      sel_valid,
    input  wire                                      sel_update,
    input  wire [                   `LG_USLOT_W-1:0] sel_uslot,
    input  wire [                               1:0] sel_kind,
    input  wire [                    `LG_LANE_W-1:0] sel_lane,
    input  wire [                         WIN_W-1:0] sel_slot,
    input  wire [                         JOB_W-1:0] sel_job,
    input  wire [                     `LG_FMT_W-1:0] sel_fmt,
    input  wire [                     `LG_DIM_W-1:0] sel_dim,
    input  wire                                      sel_first,
    input  wire                                      sel_has_entry,
    input  wire [                  `LG_BAGLEN_W-1:0] sel_count,
    input  wire [                      `LG_EC_W-1:0] sel_cause,
    input  wire [                               1:0] sel_resp,
    input  wire [                     `LG_POS_W-1:0] sel_pos,
    output wire [                 `LG_NUM_LANES-1:0] lane_ready,
    output wire                                      update_ready,
    input  wire [                 `LG_NUM_LANES-1:0] lane_abort,
    input  wire [                   `LG_ENTRY_W-1:0] slot_entry,
    input  wire [                   `LG_CHUNK_W-1:0] slot_chunk,
    input  wire [                               1:0] slot_resp,
    input  wire [                              31:0] slot_weight,
    input  wire [                               5:0] slot_offset,
    input  wire [`LG_NUM_LANES*`LG_NUM_GROUPS*2-1:0] acc_busy,
    input  wire [                `LG_NUM_USLOTS-1:0] uslot_ready,
    output wire                                      done_valid,
    output wire [                    `LG_LANE_W-1:0] done_lane,
    output wire [                         WIN_W-1:0] done_slot,
    output wire [                               7:0] bank_rd_en,
    output wire [                           8*7-1:0] bank_rd_row,
    input  wire [                  8*`LG_DATA_W-1:0] bank_rd_data,
    output wire                                      dl_valid,
    input  wire                                      dl_ready,
    output wire [                    `LG_LANE_W-1:0] dl_lane,
    output wire [                         JOB_W-1:0] dl_job,
    output wire                                      dl_update,
    output wire [                   `LG_USLOT_W-1:0] dl_uslot,
    output wire [                   `LG_GROUP_W-1:0] dl_group,
    output wire                                      dl_half,
    output wire [                     `LG_LANES-1:0] dl_mask,
    output wire                                      dl_first,
    output wire                                      dl_last,
    output wire [                     `LG_FMT_W-1:0] dl_fmt,
    output wire [              `LG_CHUNK_DATA_W-1:0] dl_data,
    output wire [                              31:0] dl_weight,
    output wire [                              31:0] dl_scale,
    output wire [                              31:0] dl_bias,
    output wire                                      dl_end,
    output wire [                  `LG_BAGLEN_W-1:0] dl_count,
    output wire [                      `LG_EC_W-1:0] dl_cause,
    output wire [                               1:0] dl_resp,
    output wire [                     `LG_POS_W-1:0] dl_pos,
    input  wire                                      drop_valid,
    output wire                                      drop_ready,
    input  wire [                   `LG_ENTRY_W-1:0] drop_entry,
    output wire                                      dd_valid,
    output wire [                   `LG_ENTRY_W-1:0] dd_entry
);

    localparam KIND_ROW = 2'd0;
    localparam KIND_END = 2'd1;
    localparam KIND_ERROR = 2'd2;
    localparam KIND_DROP = 2'd3;

    localparam NUM_LANES = `LG_NUM_LANES;
    localparam NUM_CTX = NUM_LANES + 1;
    localparam CTX_W = `LG_LANE_W + 1;
    localparam [CTX_W-1:0] UPDATE_CTX = NUM_LANES;
    localparam NUM_BANKS = 8;
    localparam BANK_ROW_W = `LG_LAND_ADDR_W - 3;
    localparam X_W = 12;
    localparam KEY_W = `LG_GROUP_W + 1;
    localparam CHUNKS_W = `LG_DIM_W - 5;
    localparam LEN_W = 8;
    localparam GAP_W = 3;
    localparam CHUNK_BYTES = `LG_CHUNK_DATA_W / 8;
    localparam WINDOW_W = 3 * `LG_DATA_W;

    // Header of a quantized row, FP32 scale then FP32 bias
    localparam HEADER_BYTES = 8;

    // The accumulate loop of one (lane, group, half) is four cycles, so the
    // same chunk of two rows of a lane must issue at least four advances
    // apart.
    localparam LOOP_CYCLES = 4;

    integer                    i;

    reg                        dl_valid_reg;
    wire                       advance = !dl_valid_reg || dl_ready;
    wire                       s3_move;

    // S1: selected slot, records arrive from the slot RAMs
    reg                        s1_valid_reg;
    reg     [             1:0] s1_kind_reg;
    reg     [       CTX_W-1:0] s1_ctx_reg;
    reg     [       WIN_W-1:0] s1_slot_reg;
    reg     [       JOB_W-1:0] s1_job_reg;
    reg     [   `LG_FMT_W-1:0] s1_fmt_reg;
    reg     [   `LG_DIM_W-1:0] s1_dim_reg;
    reg                        s1_first_reg;
    reg                        s1_has_entry_reg;
    reg     [`LG_BAGLEN_W-1:0] s1_count_reg;
    reg     [    `LG_EC_W-1:0] s1_cause_reg;
    reg     [             1:0] s1_resp_reg;
    reg     [   `LG_POS_W-1:0] s1_pos_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg <= 1'b0;
        end else begin
            s1_valid_reg <= sel_valid;
        end
    end

    always @(posedge clk) begin
        if (sel_valid) begin
            s1_kind_reg      <= sel_kind;
            s1_ctx_reg       <= sel_update ? UPDATE_CTX : {1'b0, sel_lane};
            s1_slot_reg      <= sel_update ? {{(WIN_W - `LG_USLOT_W) {1'b0}}, sel_uslot} : sel_slot;
            s1_job_reg       <= sel_job;
            s1_fmt_reg       <= sel_fmt;
            s1_dim_reg       <= sel_dim;
            s1_first_reg     <= sel_first;
            s1_has_entry_reg <= sel_has_entry;
            s1_count_reg     <= sel_count;
            s1_cause_reg     <= sel_cause;
            s1_resp_reg      <= sel_resp;
            s1_pos_reg       <= sel_pos;
        end
    end

    // Row geometry of the arriving item
    wire s1_fp32 = s1_fmt_reg == `LG_FMT_FP32;
    wire s1_wide = (s1_fmt_reg == `LG_FMT_BF16) || (s1_fmt_reg == `LG_FMT_FP16);
    wire s1_int4 = s1_fmt_reg == `LG_FMT_INT4;
    wire s1_quant = (s1_fmt_reg == `LG_FMT_INT8) || s1_int4;
    wire s1_row = s1_kind_reg == KIND_ROW;
    wire [X_W-1:0] s1_stride = (s1_fp32 || s1_wide) ? 12'd128 : s1_int4 ? 12'd32 : 12'd64;
    wire [CHUNKS_W-1:0] s1_chunks = s1_fp32 ? s1_dim_reg[`LG_DIM_W-1:5] + {{(CHUNKS_W - 1) {1'b0}}, |s1_dim_reg[4:0]}
                                            : {1'b0, s1_dim_reg[`LG_DIM_W-1:6]} + {{(CHUNKS_W - 1) {1'b0}}, |s1_dim_reg[5:0]};
    wire [GAP_W-1:0] s1_need = (s1_chunks >= LOOP_CYCLES) ? 3'd1 : LOOP_CYCLES[GAP_W-1:0] + 3'd1 - s1_chunks[GAP_W-1:0];
    wire [X_W-1:0] s1_next_x = {{(X_W - 6) {1'b0}}, slot_offset} + (s1_quant ? HEADER_BYTES[X_W-1:0] : {X_W{1'b0}})
                               + s1_stride;
    wire [`LG_LAND_ADDR_W-1:0] s1_base = {slot_chunk, 1'b0};

    // Row contexts, one per lane
    reg [NUM_CTX-1:0] ctx_valid_reg;
    reg [NUM_CTX-1:0] ctx_row_reg;
    reg [NUM_CTX-1:0] ctx_fresh_reg;
    reg [NUM_CTX-1:0] ctx_last_reg;
    reg [NUM_CTX-1:0] ctx_header_reg;
    reg [NUM_CTX-1:0] ctx_first_reg;
    reg [NUM_CTX-1:0] ctx_has_entry_reg;
    reg [NUM_CTX-1:0] ctx_fp32_reg;
    reg [1:0] ctx_kind_reg[0:NUM_CTX-1];
    reg [WIN_W-1:0] ctx_slot_reg[0:NUM_CTX-1];
    reg [JOB_W-1:0] ctx_job_reg[0:NUM_CTX-1];
    reg [`LG_FMT_W-1:0] ctx_fmt_reg[0:NUM_CTX-1];
    reg [`LG_ENTRY_W-1:0] ctx_entry_reg[0:NUM_CTX-1];
    reg [31:0] ctx_weight_reg[0:NUM_CTX-1];
    reg [`LG_BAGLEN_W-1:0] ctx_count_reg[0:NUM_CTX-1];
    reg [`LG_EC_W-1:0] ctx_cause_reg[0:NUM_CTX-1];
    reg [1:0] ctx_resp_reg[0:NUM_CTX-1];
    reg [`LG_POS_W-1:0] ctx_pos_reg[0:NUM_CTX-1];
    reg [`LG_LAND_ADDR_W-1:0] ctx_base_reg[0:NUM_CTX-1];
    reg [`LG_LAND_ADDR_W-1:0] ctx_addr_reg[0:NUM_CTX-1];
    reg [BANK_ROW_W-1:0] ctx_row_up_reg[0:NUM_CTX-1];
    reg [5:0] ctx_shift_reg[0:NUM_CTX-1];
    reg [X_W-1:0] ctx_next_x_reg[0:NUM_CTX-1];
    reg [X_W-1:0] ctx_stride_reg[0:NUM_CTX-1];
    reg [KEY_W-1:0] ctx_key_reg[0:NUM_CTX-1];
    reg [`LG_DIM_W-1:0] ctx_left_reg[0:NUM_CTX-1];
    reg [GAP_W-1:0] ctx_need_reg[0:NUM_CTX-1];
    reg [GAP_W-1:0] lane_gap_reg[0:NUM_CTX-1];

    // Issue choice, oldest bag first. Round robin among the lanes shares the
    // delivery port evenly, so every bag finishes late and holds its lane
    // longer; serving the oldest bag first frees lanes for new bags sooner.
    // older_reg[l][m] is set while lane l's bag began delivery before lane m's.
    // The update context takes every other turn while lanes also wait.
    // Lanes of aborted queues go ahead of all of them. Their contexts need
    // neither acc_busy nor the spacing rule, so the abort term comes from
    // flops alone and stays off the acc_busy path.
    wire [NUM_CTX-1:0] issue_request;
    wire [NUM_CTX-1:0] issue_grant;
    wire [CTX_W-1:0] issue_lane;
    wire issue_any;
    wire issue_fire;
    reg [NUM_LANES-1:0] run_grant;
    reg [`LG_LANE_W-1:0] run_pick;
    reg [NUM_LANES-1:0] abort_grant;
    reg [`LG_LANE_W-1:0] abort_pick;
    wire [NUM_LANES-1:0] abort_request = ctx_valid_reg[NUM_LANES-1:0] & lane_abort;
    wire abort_any = |abort_request;
    wire [NUM_LANES-1:0] lane_grant = abort_any ? abort_grant : run_grant;
    wire [`LG_LANE_W-1:0] lane_pick = abort_any ? abort_pick : run_pick;
    wire lane_any = |issue_request[NUM_LANES-1:0];
    wire bypass_fire = !s3_move && abort_any;
    wire update_request = issue_request[UPDATE_CTX];
    reg update_turn_reg;
    wire update_grant = update_request && !abort_any && (!lane_any || update_turn_reg);
    wire [NUM_LANES-1:0] bag_begin;
    reg [NUM_LANES-1:0] older_reg[0:NUM_LANES-1];

    always @(*) begin : p_issue_pick
        integer a;
        integer b;

        run_grant   = {NUM_LANES{1'b0}};
        run_pick    = {`LG_LANE_W{1'b0}};
        abort_grant = {NUM_LANES{1'b0}};
        abort_pick  = {`LG_LANE_W{1'b0}};
        for (a = 0; a < NUM_LANES; a = a + 1) begin
            run_grant[a]   = issue_request[a];
            abort_grant[a] = abort_request[a];
            for (b = 0; b < NUM_LANES; b = b + 1) begin
                if (issue_request[b] && older_reg[b][a]) begin
                    run_grant[a] = 1'b0;
                end
                if (abort_request[b] && older_reg[b][a]) begin
                    abort_grant[a] = 1'b0;
                end
            end
            if (run_grant[a]) begin
                run_pick = a[`LG_LANE_W-1:0];
            end
            if (abort_grant[a]) begin
                abort_pick = a[`LG_LANE_W-1:0];
            end
        end
    end

    assign issue_any   = lane_any || update_request;
    assign issue_fire  = s3_move && issue_any && (advance || abort_any);
    assign issue_grant = update_grant ? {1'b1, {NUM_LANES{1'b0}}} : {1'b0, lane_grant};
    assign issue_lane  = update_grant ? UPDATE_CTX : {1'b0, lane_pick};

    always @(posedge clk) begin
        if (!rst_n) begin
            update_turn_reg <= 1'b0;
        end else if (issue_fire) begin
            update_turn_reg <= !update_grant;
        end
    end

    // A lane that begins a bag becomes the youngest
    always @(posedge clk) begin : p_issue_age
        integer a;
        integer b;

        for (a = 0; a < NUM_LANES; a = a + 1) begin
            for (b = 0; b < NUM_LANES; b = b + 1) begin
                if (!rst_n) begin
                    older_reg[a][b] <= (a < b);
                end else if (bag_begin[a]) begin
                    older_reg[a][b] <= 1'b0;
                end else if (bag_begin[b]) begin
                    older_reg[a][b] <= 1'b1;
                end
            end
        end
    end

    wire [NUM_CTX-1:0] ctx_cut;

    genvar l;
    generate
        for (l = 0; l < NUM_CTX; l = l + 1) begin : g_ctx
            wire load = s1_valid_reg && s1_ctx_reg == l;
            wire fire = (issue_fire || bypass_fire) && issue_lane == l;
            wire [`LG_DIM_W-1:0] elements = ctx_fp32_reg[l] ? 11'd32 : 11'd64;
            wire [`LG_DIM_W-1:0] left_next = ctx_left_reg[l] - elements;
            wire [`LG_LAND_ADDR_W-1:0] addr_next = ctx_base_reg[l]
                                                   + {{(`LG_LAND_ADDR_W - 6) {1'b0}}, ctx_next_x_reg[l][X_W-1:6]};
            wire busy;
            wire spaced;
            wire cut;

            if (l < NUM_LANES) begin : g_lane
                assign busy          = acc_busy[{l[`LG_LANE_W-1:0], ctx_key_reg[l]}];
                assign spaced        = !ctx_fresh_reg[l] || (lane_gap_reg[l] >= ctx_need_reg[l]);
                assign cut           = lane_abort[l];
                assign lane_ready[l] = !ctx_valid_reg[l] && !load;
            end else begin : g_update
                // A row chunk that lg_update cannot take at once would hold
                // lg_convert and every lane behind it, so the row waits here
                // until its slot has its step factor
                assign busy         = !uslot_ready[ctx_slot_reg[l][`LG_USLOT_W-1:0]];
                assign spaced       = 1'b1;
                assign cut          = 1'b0;
                assign update_ready = !ctx_valid_reg[l] && !load;
            end

            if (l < NUM_LANES) begin : g_age
                assign bag_begin[l] = load && s1_first_reg;
            end

            assign issue_request[l] = ctx_valid_reg[l] && (!ctx_row_reg[l] || cut || (!busy && spaced));
            assign ctx_cut[l] = cut;

            always @(posedge clk) begin
                if (!rst_n) begin
                    ctx_valid_reg[l] <= 1'b0;
                    lane_gap_reg[l]  <= {GAP_W{1'b1}};
                end else begin
                    if (load) begin
                        ctx_valid_reg[l] <= 1'b1;
                    end else if (fire && (ctx_last_reg[l] || cut)) begin
                        ctx_valid_reg[l] <= 1'b0;
                    end
                    if (fire && ctx_row_reg[l] && !cut) begin
                        lane_gap_reg[l] <= {{(GAP_W - 1) {1'b0}}, 1'b1};
                    end else if (advance && lane_gap_reg[l] != {GAP_W{1'b1}}) begin
                        lane_gap_reg[l] <= lane_gap_reg[l] + 1'b1;
                    end
                end
            end

            always @(posedge clk) begin
                if (load) begin
                    ctx_row_reg[l] <= s1_row;
                    ctx_fresh_reg[l] <= 1'b1;
                    ctx_last_reg[l] <= !s1_row || s1_chunks == {{(CHUNKS_W - 1) {1'b0}}, 1'b1};
                    ctx_header_reg[l] <= s1_quant;
                    ctx_first_reg[l] <= s1_first_reg;
                    ctx_has_entry_reg[l] <= s1_has_entry_reg;
                    ctx_fp32_reg[l] <= s1_fp32;
                    ctx_kind_reg[l] <= s1_kind_reg;
                    ctx_slot_reg[l] <= s1_slot_reg;
                    ctx_job_reg[l] <= s1_job_reg;
                    ctx_fmt_reg[l] <= s1_fmt_reg;
                    ctx_entry_reg[l] <= slot_entry;
                    ctx_weight_reg[l] <= slot_weight;
                    ctx_count_reg[l]     <= (s1_kind_reg == KIND_ERROR) ? {`LG_BAGLEN_W{1'b0}} : s1_count_reg;
                    ctx_cause_reg[l] <= s1_cause_reg;
                    ctx_resp_reg[l] <= (s1_kind_reg == KIND_ERROR) ? slot_resp : s1_resp_reg;
                    ctx_pos_reg[l] <= s1_pos_reg;
                    ctx_base_reg[l] <= s1_base;
                    ctx_addr_reg[l] <= s1_base;
                    ctx_row_up_reg[l] <= s1_base[`LG_LAND_ADDR_W-1:3] + 1'b1;
                    ctx_shift_reg[l] <= slot_offset;
                    ctx_next_x_reg[l] <= s1_next_x;
                    ctx_stride_reg[l] <= s1_stride;
                    ctx_key_reg[l] <= {KEY_W{1'b0}};
                    ctx_left_reg[l] <= s1_dim_reg;
                    ctx_need_reg[l] <= s1_need;
                end else if (fire) begin
                    ctx_fresh_reg[l]  <= 1'b0;
                    ctx_last_reg[l]   <= left_next <= elements;
                    ctx_header_reg[l] <= 1'b0;
                    ctx_addr_reg[l]   <= addr_next;
                    ctx_row_up_reg[l] <= addr_next[`LG_LAND_ADDR_W-1:3] + 1'b1;
                    ctx_shift_reg[l]  <= ctx_next_x_reg[l][5:0];
                    ctx_next_x_reg[l] <= ctx_next_x_reg[l] + ctx_stride_reg[l];
                    ctx_key_reg[l]    <= ctx_key_reg[l] + (ctx_fp32_reg[l] ? 5'd1 : 5'd2);
                    ctx_left_reg[l]   <= left_next;
                end
            end
        end
    endgenerate

    // Issued chunk. An item of an aborted lane leaves as a drop, which gives
    // the row's dd once and reads no beats.
    wire pick_cut = ctx_cut[issue_lane];
    wire [1:0] pick_kind = pick_cut ? KIND_DROP : ctx_kind_reg[issue_lane];
    wire pick_row = ctx_row_reg[issue_lane] && !pick_cut;
    wire pick_fp32 = ctx_fp32_reg[issue_lane];
    wire [`LG_FMT_W-1:0] pick_fmt = ctx_fmt_reg[issue_lane];
    wire pick_wide = (pick_fmt == `LG_FMT_BF16) || (pick_fmt == `LG_FMT_FP16);
    wire pick_int4 = pick_fmt == `LG_FMT_INT4;
    wire [KEY_W-1:0] pick_key = ctx_key_reg[issue_lane];
    wire [`LG_DIM_W-1:0] pick_left = ctx_left_reg[issue_lane];
    wire [`LG_LAND_ADDR_W-1:0] pick_addr = ctx_addr_reg[issue_lane];
    wire [BANK_ROW_W-1:0] pick_row_up = ctx_row_up_reg[issue_lane];

    wire [`LG_DIM_W-1:0] pick_elements = pick_fp32 ? 11'd32 : 11'd64;
    wire [`LG_DIM_W-1:0] take_elements = (pick_left < pick_elements) ? pick_left : pick_elements;
    wire [6:0] take = take_elements[6:0];

    /* verilator lint_off UNUSEDSIGNAL */
    // A chunk takes at most 64 elements
    wire unused_take = ^take_elements[`LG_DIM_W-1:7];
    /* verilator lint_on UNUSEDSIGNAL */

    wire [LEN_W-1:0] take_bytes = pick_fp32 ? {take[5:0], 2'b00} :
                                  pick_wide ? {take, 1'b0} :
                                  pick_int4 ? {2'b00, take[6:1]} : {1'b0, take};

    reg [`LG_LANES-1:0] take_mask;

    always @(*) begin
        for (i = 0; i < `LG_LANES; i = i + 1) begin
            take_mask[i] = (i < take);
        end
    end

    // Three consecutive beats are in three different banks. A chunk is never
    // quiet, so it issues only with advance.
    wire read_chunk = advance && issue_any && pick_row;

    genvar b;
    generate
        for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_read
            // A borrow means the beat lies in the next bank row
            wire [3:0] step = {1'b0, b[2:0]} - {1'b0, pick_addr[2:0]};
            assign bank_rd_en[b] = read_chunk && (step[2:0] < 3'd3);
            assign bank_rd_row[b*BANK_ROW_W+:BANK_ROW_W] = step[3] ? pick_row_up : pick_addr[`LG_LAND_ADDR_W-1:3];
        end
    endgenerate

    // S3: beats read, realign next
    reg                    s3_valid_reg;
    reg [             1:0] s3_kind_reg;
    reg [       CTX_W-1:0] s3_lane_reg;
    reg [       WIN_W-1:0] s3_slot_reg;
    reg [       JOB_W-1:0] s3_job_reg;
    reg [   `LG_FMT_W-1:0] s3_fmt_reg;
    reg                    s3_first_reg;
    reg                    s3_last_reg;
    reg                    s3_has_entry_reg;
    reg [ `LG_ENTRY_W-1:0] s3_entry_reg;
    reg [            31:0] s3_weight_reg;
    reg [`LG_BAGLEN_W-1:0] s3_count_reg;
    reg [    `LG_EC_W-1:0] s3_cause_reg;
    reg [             1:0] s3_resp_reg;
    reg [   `LG_POS_W-1:0] s3_pos_reg;
    reg [ `LG_GROUP_W-1:0] s3_group_reg;
    reg                    s3_half_reg;
    reg [   `LG_LANES-1:0] s3_mask_reg;
    reg [             2:0] s3_bank_reg;
    reg [             5:0] s3_shift_reg;
    reg                    s3_header_reg;
    reg [       LEN_W-1:0] s3_len_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s3_valid_reg <= 1'b0;
        end else if (s3_move) begin
            s3_valid_reg <= issue_fire;
        end
    end

    always @(posedge clk) begin
        if (s3_move) begin
            s3_kind_reg <= pick_kind;
            s3_lane_reg <= issue_lane;
            s3_slot_reg <= ctx_slot_reg[issue_lane];
            s3_job_reg <= ctx_job_reg[issue_lane];
            s3_fmt_reg <= pick_fmt;
            s3_first_reg <= (issue_lane == UPDATE_CTX) ? ctx_fresh_reg[issue_lane] : ctx_first_reg[issue_lane];
            s3_last_reg <= ctx_last_reg[issue_lane];
            s3_has_entry_reg <= ctx_has_entry_reg[issue_lane];
            s3_entry_reg <= ctx_entry_reg[issue_lane];
            s3_weight_reg <= ctx_weight_reg[issue_lane];
            s3_count_reg <= ctx_count_reg[issue_lane];
            s3_cause_reg <= ctx_cause_reg[issue_lane];
            s3_resp_reg <= ctx_resp_reg[issue_lane];
            s3_pos_reg <= ctx_pos_reg[issue_lane];
            s3_group_reg <= pick_key[KEY_W-1:1];
            s3_half_reg <= pick_key[0];
            s3_mask_reg      <= pick_key[0] ? {take_mask[`LG_LANES/2-1:0], {(`LG_LANES / 2) {1'b0}}} : take_mask;
            s3_bank_reg <= pick_addr[2:0];
            s3_shift_reg <= ctx_shift_reg[issue_lane];
            s3_header_reg <= ctx_header_reg[issue_lane];
            s3_len_reg <= take_bytes;
        end
    end

    // Realign
    wire [WINDOW_W-1:0] window;

    generate
        for (b = 0; b < 3; b = b + 1) begin : g_window
            wire [2:0] bank = s3_bank_reg + b[2:0];
            assign window[b*`LG_DATA_W+:`LG_DATA_W] = bank_rd_data[bank*`LG_DATA_W+:`LG_DATA_W];
        end
    endgenerate

    wire [WINDOW_W-1:0] shifted = window >> {s3_shift_reg, 3'b000};
    wire [`LG_CHUNK_DATA_W-1:0] aligned = s3_header_reg ? {{(HEADER_BYTES * 8) {1'b0}},
                                                           shifted[`LG_CHUNK_DATA_W-1:HEADER_BYTES*8]}
                                                         : shifted[`LG_CHUNK_DATA_W-1:0];

    reg [`LG_CHUNK_DATA_W-1:0] chunk_data;

    always @(*) begin
        for (i = 0; i < CHUNK_BYTES; i = i + 1) begin
            chunk_data[i*8+:8] = (i < s3_len_reg) ? aligned[i*8+:8] : 8'd0;
        end
    end

    // Output
    reg [`LG_LANE_W-1:0] dl_lane_reg;
    reg [JOB_W-1:0] dl_job_reg;
    reg dl_update_reg;
    reg [`LG_USLOT_W-1:0] dl_uslot_reg;
    reg [`LG_GROUP_W-1:0] dl_group_reg;
    reg dl_half_reg;
    reg [`LG_LANES-1:0] dl_mask_reg;
    reg dl_first_reg;
    reg dl_last_reg;
    reg [`LG_FMT_W-1:0] dl_fmt_reg;
    reg [`LG_CHUNK_DATA_W-1:0] dl_data_reg;
    reg [31:0] dl_weight_reg;
    reg [31:0] dl_scale_reg;
    reg [31:0] dl_bias_reg;
    reg dl_end_reg;
    reg [`LG_BAGLEN_W-1:0] dl_count_reg;
    reg [`LG_EC_W-1:0] dl_cause_reg;
    reg [1:0] dl_resp_reg;
    reg [`LG_POS_W-1:0] dl_pos_reg;
    reg [31:0] lane_scale_reg[0:NUM_CTX-1];
    reg [31:0] lane_bias_reg[0:NUM_CTX-1];
    reg dd_valid_reg;
    reg [`LG_ENTRY_W-1:0] dd_entry_reg;

    // An item of a lane aborted after its issue stays out of dl_* as well. It
    // still gives its dd and done, and the rest of its row is cut at issue.
    wire s3_row = s3_kind_reg == KIND_ROW;
    wire s3_update = s3_lane_reg == UPDATE_CTX;
    wire s3_cut = !s3_update && lane_abort[s3_lane_reg[`LG_LANE_W-1:0]];
    wire s3_out = s3_valid_reg && s3_kind_reg != KIND_DROP && !s3_cut;
    wire s3_release = s3_valid_reg && ((s3_row && s3_last_reg) || (!s3_row && s3_has_entry_reg));
    wire pipe_release = s3_move && s3_release;
    wire [31:0] header_scale = shifted[31:0];
    wire [31:0] header_bias = shifted[63:32];

    // A drop that bypasses S3 comes from the aborted pick, which depends on
    // flops alone, so done and dd stay off the acc_busy path.
    wire bypass_release = bypass_fire && ctx_has_entry_reg[{1'b0, abort_pick}];
    wire [`LG_ENTRY_W-1:0] bypass_entry = ctx_entry_reg[{1'b0, abort_pick}];

    // S3 moves without the output register only when it is empty or holds an
    // item of an aborted lane, so traffic of running queues keeps its timing
    assign s3_move = advance || !s3_valid_reg || s3_cut;
    assign done_valid = (s3_move && s3_valid_reg && (!s3_row || s3_last_reg) && !s3_update) || bypass_fire;
    assign done_lane = bypass_fire ? abort_pick : s3_lane_reg[`LG_LANE_W-1:0];
    assign done_slot = bypass_fire ? ctx_slot_reg[{1'b0, abort_pick}] : s3_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            dl_valid_reg <= 1'b0;
            dd_valid_reg <= 1'b0;
        end else begin
            if (advance) begin
                dl_valid_reg <= s3_out;
            end
            dd_valid_reg <= pipe_release || bypass_release || drop_valid;
        end
    end

    // Dropped waiters from the window take dd when delivery has none
    assign drop_ready = !pipe_release && !bypass_release;

    always @(posedge clk) begin
        if (pipe_release) begin
            dd_entry_reg <= s3_entry_reg;
        end else if (bypass_release) begin
            dd_entry_reg <= bypass_entry;
        end else if (drop_valid) begin
            dd_entry_reg <= drop_entry;
        end
    end

    // The scale and bias come with a row's first chunk and are kept per lane
    // for the rest of the row, because rows of other lanes come in between.
    always @(posedge clk) begin
        if (advance && s3_out && s3_header_reg) begin
            lane_scale_reg[s3_lane_reg] <= header_scale;
            lane_bias_reg[s3_lane_reg]  <= header_bias;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            dl_lane_reg   <= s3_update ? {`LG_LANE_W{1'b0}} : s3_lane_reg[`LG_LANE_W-1:0];
            dl_job_reg    <= s3_job_reg;
            dl_update_reg <= s3_update;
            dl_uslot_reg  <= s3_slot_reg[`LG_USLOT_W-1:0];
            dl_group_reg  <= s3_group_reg;
            dl_half_reg   <= s3_half_reg;
            dl_mask_reg   <= s3_row ? s3_mask_reg : {`LG_LANES{1'b0}};
            dl_first_reg  <= s3_row && s3_first_reg;
            dl_last_reg   <= s3_row && s3_last_reg;
            dl_fmt_reg    <= s3_fmt_reg;
            dl_data_reg   <= s3_row ? chunk_data : {`LG_CHUNK_DATA_W{1'b0}};
            dl_weight_reg <= s3_weight_reg;
            dl_scale_reg  <= s3_header_reg ? header_scale : lane_scale_reg[s3_lane_reg];
            dl_bias_reg   <= s3_header_reg ? header_bias : lane_bias_reg[s3_lane_reg];
            dl_end_reg    <= !s3_row;
            dl_count_reg  <= s3_count_reg;
            dl_cause_reg  <= s3_cause_reg;
            dl_resp_reg   <= s3_resp_reg;
            dl_pos_reg    <= s3_pos_reg;
        end
    end

    assign dl_valid  = dl_valid_reg;
    assign dl_lane   = dl_lane_reg;
    assign dl_job    = dl_job_reg;
    assign dl_update = dl_update_reg;
    assign dl_uslot  = dl_uslot_reg;
    assign dl_group  = dl_group_reg;
    assign dl_half   = dl_half_reg;
    assign dl_mask   = dl_mask_reg;
    assign dl_first  = dl_first_reg;
    assign dl_last   = dl_last_reg;
    assign dl_fmt    = dl_fmt_reg;
    assign dl_data   = dl_data_reg;
    assign dl_weight = dl_weight_reg;
    assign dl_scale  = dl_scale_reg;
    assign dl_bias   = dl_bias_reg;
    assign dl_end    = dl_end_reg;
    assign dl_count  = dl_count_reg;
    assign dl_cause  = dl_cause_reg;
    assign dl_resp   = dl_resp_reg;
    assign dl_pos    = dl_pos_reg;
    assign dd_valid  = dd_valid_reg;
    assign dd_entry  = dd_entry_reg;

    /* verilator lint_off UNUSEDSIGNAL */
    // The top of the window only carries bytes past a 128-byte chunk, the
    // end kind needs no decoding of its own, and the grant is used by index.
    wire unused_deliver = (^shifted[WINDOW_W-1:`LG_CHUNK_DATA_W]) ^ (s3_kind_reg == KIND_END) ^ (^issue_grant);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
