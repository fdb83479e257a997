`include "lg_defines.vh"

// Delivery pipeline from the windows to lg_convert. S1 holds the selected
// slot while its records are read, S2 walks a row chunk by chunk and reads
// the three landing beats that can hold a chunk, and S3 realigns them to the
// chunk's first byte. One chunk leaves per cycle, and the whole pipeline
// stops while lg_convert holds dl_ready low.
module lg_assemble_deliver (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        sel_valid,
    input  wire [                 1:0] sel_kind,
    input  wire [      `LG_LANE_W-1:0] sel_lane,
    input  wire [       `LG_WIN_W-1:0] sel_slot,
    input  wire [       `LG_JOB_W-1:0] sel_job,
    input  wire [       `LG_FMT_W-1:0] sel_fmt,
    input  wire [       `LG_DIM_W-1:0] sel_dim,
    input  wire                        sel_first,
    input  wire                        sel_has_entry,
    input  wire [    `LG_BAGLEN_W-1:0] sel_count,
    input  wire [        `LG_EC_W-1:0] sel_cause,
    input  wire [                 1:0] sel_resp,
    input  wire [       `LG_POS_W-1:0] sel_pos,
    output wire                        sel_take,
    input  wire [     `LG_ENTRY_W-1:0] slot_entry,
    input  wire [     `LG_CHUNK_W-1:0] slot_chunk,
    input  wire [                 1:0] slot_resp,
    input  wire [                31:0] slot_weight,
    input  wire [                 5:0] slot_offset,
    output wire                        pipe_advance,
    output wire                        row_start,
    output wire [      `LG_LANE_W-1:0] row_start_lane,
    output wire                        done_valid,
    output wire [      `LG_LANE_W-1:0] done_lane,
    output wire [       `LG_WIN_W-1:0] done_slot,
    input  wire                        upd_valid,
    output wire                        upd_take,
    input  wire [     `LG_ENTRY_W-1:0] upd_entry,
    output wire [                 7:0] bank_rd_en,
    output wire [             8*7-1:0] bank_rd_row,
    input  wire [    8*`LG_DATA_W-1:0] bank_rd_data,
    output wire                        dl_valid,
    input  wire                        dl_ready,
    output wire [      `LG_LANE_W-1:0] dl_lane,
    output wire [       `LG_JOB_W-1:0] dl_job,
    output wire [     `LG_GROUP_W-1:0] dl_group,
    output wire                        dl_half,
    output wire [       `LG_LANES-1:0] dl_mask,
    output wire                        dl_first,
    output wire                        dl_last,
    output wire [       `LG_FMT_W-1:0] dl_fmt,
    output wire [`LG_CHUNK_DATA_W-1:0] dl_data,
    output wire [                31:0] dl_weight,
    output wire [                31:0] dl_scale,
    output wire [                31:0] dl_bias,
    output wire                        dl_end,
    output wire [    `LG_BAGLEN_W-1:0] dl_count,
    output wire [        `LG_EC_W-1:0] dl_cause,
    output wire [                 1:0] dl_resp,
    output wire [       `LG_POS_W-1:0] dl_pos,
    output wire                        dd_valid,
    output wire [     `LG_ENTRY_W-1:0] dd_entry
);

    localparam KIND_ROW = 2'd0;
    localparam KIND_END = 2'd1;
    localparam KIND_ERROR = 2'd2;
    localparam KIND_DROP = 2'd3;

    localparam NUM_BANKS = 8;
    localparam BANK_ROW_W = `LG_LAND_ADDR_W - 3;
    localparam X_W = 12;
    localparam CHUNK_IDX_W = 5;
    localparam LEN_W = 8;
    localparam CHUNK_BYTES = `LG_CHUNK_DATA_W / 8;
    localparam WINDOW_W = 3 * `LG_DATA_W;

    // Header of a quantized row, FP32 scale then FP32 bias
    localparam HEADER_BYTES = 8;

    integer i;

    reg dl_valid_reg;
    wire advance = !dl_valid_reg || dl_ready;

    // S1: selected slot, records arrive from the slot RAMs
    reg s1_valid_reg;
    reg [1:0] s1_kind_reg;
    reg [`LG_LANE_W-1:0] s1_lane_reg;
    reg [`LG_WIN_W-1:0] s1_slot_reg;
    reg [`LG_JOB_W-1:0] s1_job_reg;
    reg [`LG_FMT_W-1:0] s1_fmt_reg;
    reg [`LG_DIM_W-1:0] s1_dim_reg;
    reg s1_first_reg;
    reg s1_has_entry_reg;
    reg [`LG_BAGLEN_W-1:0] s1_count_reg;
    reg [`LG_EC_W-1:0] s1_cause_reg;
    reg [1:0] s1_resp_reg;
    reg [`LG_POS_W-1:0] s1_pos_reg;

    // S2: chunk sequencer
    reg s2_valid_reg;
    reg [1:0] s2_kind_reg;
    reg [`LG_LANE_W-1:0] s2_lane_reg;
    reg [`LG_WIN_W-1:0] s2_slot_reg;
    reg [`LG_JOB_W-1:0] s2_job_reg;
    reg [`LG_FMT_W-1:0] s2_fmt_reg;
    reg s2_first_reg;
    reg s2_has_entry_reg;
    reg [`LG_ENTRY_W-1:0] s2_entry_reg;
    reg [31:0] s2_weight_reg;
    reg [`LG_BAGLEN_W-1:0] s2_count_reg;
    reg [`LG_EC_W-1:0] s2_cause_reg;
    reg [1:0] s2_resp_reg;
    reg [`LG_POS_W-1:0] s2_pos_reg;
    reg [`LG_LAND_ADDR_W-1:0] s2_base_reg;
    reg [X_W-1:0] s2_x_reg;
    reg [5:0] s2_offset_reg;
    reg [CHUNK_IDX_W-1:0] s2_index_reg;
    reg [CHUNK_IDX_W:0] s2_chunks_reg;
    reg [`LG_DIM_W-1:0] s2_left_reg;

    // S3: beats read, realign next
    reg s3_valid_reg;
    reg [1:0] s3_kind_reg;
    reg [`LG_LANE_W-1:0] s3_lane_reg;
    reg [`LG_WIN_W-1:0] s3_slot_reg;
    reg [`LG_JOB_W-1:0] s3_job_reg;
    reg [`LG_FMT_W-1:0] s3_fmt_reg;
    reg s3_first_reg;
    reg s3_last_reg;
    reg s3_has_entry_reg;
    reg [`LG_ENTRY_W-1:0] s3_entry_reg;
    reg [31:0] s3_weight_reg;
    reg [`LG_BAGLEN_W-1:0] s3_count_reg;
    reg [`LG_EC_W-1:0] s3_cause_reg;
    reg [1:0] s3_resp_reg;
    reg [`LG_POS_W-1:0] s3_pos_reg;
    reg [`LG_GROUP_W-1:0] s3_group_reg;
    reg s3_half_reg;
    reg [`LG_LANES-1:0] s3_mask_reg;
    reg [2:0] s3_bank_reg;
    reg [5:0] s3_shift_reg;
    reg s3_header_reg;
    reg [LEN_W-1:0] s3_len_reg;

    // Handshakes between stages
    wire s2_row = s2_kind_reg == KIND_ROW;
    wire s2_final = !s2_row || ({1'b0, s2_index_reg} == s2_chunks_reg - 1'b1);
    wire s2_free = !s2_valid_reg || s2_final;
    wire s1_move = advance && s1_valid_reg && s2_free;

    assign sel_take       = advance && (!s1_valid_reg || s1_move);
    assign pipe_advance   = advance;
    assign row_start      = s1_move && s1_kind_reg == KIND_ROW;
    assign row_start_lane = s1_lane_reg;

    wire sel_fire = sel_take && sel_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
            s3_valid_reg <= 1'b0;
        end else if (advance) begin
            if (sel_take) begin
                s1_valid_reg <= sel_valid;
            end
            if (s2_free) begin
                s2_valid_reg <= s1_valid_reg;
            end
            s3_valid_reg <= s2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (sel_fire) begin
            s1_kind_reg      <= sel_kind;
            s1_lane_reg      <= sel_lane;
            s1_slot_reg      <= sel_slot;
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

    // Chunk geometry
    wire s2_fp32 = s2_fmt_reg == `LG_FMT_FP32;
    wire s2_wide = (s2_fmt_reg == `LG_FMT_BF16) || (s2_fmt_reg == `LG_FMT_FP16);
    wire s2_int4 = s2_fmt_reg == `LG_FMT_INT4;
    wire s2_quant = (s2_fmt_reg == `LG_FMT_INT8) || s2_int4;
    wire [X_W-1:0] chunk_stride = (s2_fp32 || s2_wide) ? 12'd128 : s2_int4 ? 12'd32 : 12'd64;
    wire [`LG_DIM_W-1:0] chunk_elements = s2_fp32 ? 11'd32 : 11'd64;

    // Row geometry
    wire s1_fp32 = s1_fmt_reg == `LG_FMT_FP32;
    wire s1_int4 = s1_fmt_reg == `LG_FMT_INT4;
    wire s1_quant = (s1_fmt_reg == `LG_FMT_INT8) || s1_int4;
    wire [CHUNK_IDX_W:0] s1_chunks = s1_fp32 ? s1_dim_reg[CHUNK_IDX_W+5:5] + {{CHUNK_IDX_W{1'b0}}, |s1_dim_reg[4:0]}
                                             : {1'b0, s1_dim_reg[`LG_DIM_W-1:6]} + {{CHUNK_IDX_W{1'b0}}, |s1_dim_reg[5:0]};
    wire [X_W-1:0] s1_x = {{(X_W - 6) {1'b0}}, slot_offset} + (s1_quant ? HEADER_BYTES[X_W-1:0] : {X_W{1'b0}});

    always @(posedge clk) begin
        if (s1_move) begin
            s2_kind_reg      <= s1_kind_reg;
            s2_lane_reg      <= s1_lane_reg;
            s2_slot_reg      <= s1_slot_reg;
            s2_job_reg       <= s1_job_reg;
            s2_fmt_reg       <= s1_fmt_reg;
            s2_first_reg     <= s1_first_reg;
            s2_has_entry_reg <= s1_has_entry_reg;
            s2_entry_reg     <= slot_entry;
            s2_weight_reg    <= slot_weight;
            s2_count_reg     <= (s1_kind_reg == KIND_ERROR) ? {`LG_BAGLEN_W{1'b0}} : s1_count_reg;
            s2_cause_reg     <= s1_cause_reg;
            s2_resp_reg      <= (s1_kind_reg == KIND_ERROR) ? slot_resp : s1_resp_reg;
            s2_pos_reg       <= s1_pos_reg;
            s2_base_reg      <= {slot_chunk, 1'b0};
            s2_x_reg         <= s1_x;
            s2_offset_reg    <= slot_offset;
            s2_index_reg     <= {CHUNK_IDX_W{1'b0}};
            s2_chunks_reg    <= s1_chunks;
            s2_left_reg      <= s1_dim_reg;
        end else if (advance && s2_valid_reg) begin
            s2_index_reg <= s2_index_reg + 1'b1;
            s2_x_reg     <= s2_x_reg + chunk_stride;
            s2_left_reg  <= s2_left_reg - chunk_elements;
        end
    end

    // Chunk of the row
    wire [`LG_DIM_W-1:0] take_elements = (s2_left_reg < chunk_elements) ? s2_left_reg : chunk_elements;
    wire [6:0] take = take_elements[6:0];

    /* verilator lint_off UNUSEDSIGNAL */
    // A chunk takes at most 64 elements, and bank rows drop the bank bits
    wire unused_take = ^take_elements[`LG_DIM_W-1:7];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [LEN_W-1:0] take_bytes = s2_fp32 ? {take[5:0], 2'b00} :
                                  s2_wide ? {take, 1'b0} :
                                  s2_int4 ? {2'b00, take[6:1]} : {1'b0, take};
    wire header_chunk = s2_quant && s2_index_reg == {CHUNK_IDX_W{1'b0}};
    wire [5:0] first_beat = header_chunk ? 6'd0 : s2_x_reg[X_W-1:6];
    wire [5:0] chunk_shift = header_chunk ? s2_offset_reg : s2_x_reg[5:0];
    wire [`LG_LAND_ADDR_W-1:0] chunk_addr = s2_base_reg + {{(`LG_LAND_ADDR_W - 6) {1'b0}}, first_beat};

    reg [`LG_LANES-1:0] take_mask;

    always @(*) begin
        for (i = 0; i < `LG_LANES; i = i + 1) begin
            take_mask[i] = (i < take);
        end
    end

    // Three consecutive beats are in three different banks
    wire read_chunk = advance && s2_valid_reg && s2_row;

    genvar b;
    generate
        for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_read
            wire [2:0] step = b[2:0] - chunk_addr[2:0];
            wire [`LG_LAND_ADDR_W-1:0] beat_addr = chunk_addr + {{(`LG_LAND_ADDR_W - 3) {1'b0}}, step};
            assign bank_rd_en[b] = read_chunk && (step < 3'd3);
            assign bank_rd_row[b*BANK_ROW_W+:BANK_ROW_W] = beat_addr[`LG_LAND_ADDR_W-1:3];

            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_bank = ^beat_addr[2:0];
            /* verilator lint_on UNUSEDSIGNAL */
        end
    endgenerate

    always @(posedge clk) begin
        if (advance) begin
            s3_kind_reg <= s2_kind_reg;
            s3_lane_reg <= s2_lane_reg;
            s3_slot_reg <= s2_slot_reg;
            s3_job_reg <= s2_job_reg;
            s3_fmt_reg <= s2_fmt_reg;
            s3_first_reg <= s2_first_reg;
            s3_last_reg <= s2_final;
            s3_has_entry_reg <= s2_has_entry_reg;
            s3_entry_reg <= s2_entry_reg;
            s3_weight_reg <= s2_weight_reg;
            s3_count_reg <= s2_count_reg;
            s3_cause_reg <= s2_cause_reg;
            s3_resp_reg <= s2_resp_reg;
            s3_pos_reg <= s2_pos_reg;
            s3_group_reg <= s2_fp32 ? s2_index_reg[`LG_GROUP_W:1] : s2_index_reg[`LG_GROUP_W-1:0];
            s3_half_reg <= s2_fp32 && s2_index_reg[0];
            s3_mask_reg      <= (s2_fp32 && s2_index_reg[0]) ? {take_mask[`LG_LANES/2-1:0], {(`LG_LANES / 2) {1'b0}}}
                                                             : take_mask;
            s3_bank_reg <= chunk_addr[2:0];
            s3_shift_reg <= chunk_shift;
            s3_header_reg <= header_chunk;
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
    reg [`LG_JOB_W-1:0] dl_job_reg;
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
    reg [31:0] row_scale_reg;
    reg [31:0] row_bias_reg;
    reg dd_valid_reg;
    reg [`LG_ENTRY_W-1:0] dd_entry_reg;

    wire s3_row = s3_kind_reg == KIND_ROW;
    wire s3_out = s3_valid_reg && s3_kind_reg != KIND_DROP;
    wire s3_release = s3_valid_reg && ((s3_row && s3_last_reg) || (!s3_row && s3_has_entry_reg));
    wire pipe_release = advance && s3_release;
    wire [31:0] header_scale = shifted[31:0];
    wire [31:0] header_bias = shifted[63:32];

    assign done_valid = advance && s3_valid_reg && (!s3_row || s3_last_reg);
    assign done_lane  = s3_lane_reg;
    assign done_slot  = s3_slot_reg;
    assign upd_take   = upd_valid && !pipe_release;

    always @(posedge clk) begin
        if (!rst_n) begin
            dl_valid_reg <= 1'b0;
            dd_valid_reg <= 1'b0;
        end else begin
            if (advance) begin
                dl_valid_reg <= s3_out;
            end
            dd_valid_reg <= pipe_release || upd_valid;
        end
    end

    always @(posedge clk) begin
        if (pipe_release) begin
            dd_entry_reg <= s3_entry_reg;
        end else if (upd_valid) begin
            dd_entry_reg <= upd_entry;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            dl_lane_reg   <= s3_lane_reg;
            dl_job_reg    <= s3_job_reg;
            dl_group_reg  <= s3_group_reg;
            dl_half_reg   <= s3_half_reg;
            dl_mask_reg   <= s3_row ? s3_mask_reg : {`LG_LANES{1'b0}};
            dl_first_reg  <= s3_row && s3_first_reg;
            dl_last_reg   <= s3_row && s3_last_reg;
            dl_fmt_reg    <= s3_fmt_reg;
            dl_data_reg   <= s3_row ? chunk_data : {`LG_CHUNK_DATA_W{1'b0}};
            dl_weight_reg <= s3_weight_reg;
            dl_scale_reg  <= s3_header_reg ? header_scale : row_scale_reg;
            dl_bias_reg   <= s3_header_reg ? header_bias : row_bias_reg;
            dl_end_reg    <= !s3_row;
            dl_count_reg  <= s3_count_reg;
            dl_cause_reg  <= s3_cause_reg;
            dl_resp_reg   <= s3_resp_reg;
            dl_pos_reg    <= s3_pos_reg;
            if (s3_valid_reg && s3_header_reg) begin
                row_scale_reg <= header_scale;
                row_bias_reg  <= header_bias;
            end
        end
    end

    assign dl_valid  = dl_valid_reg;
    assign dl_lane   = dl_lane_reg;
    assign dl_job    = dl_job_reg;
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
    // The top of the window only carries bytes past a 128-byte chunk, and
    // the end kind needs no decoding of its own.
    wire unused_deliver = (^shifted[WINDOW_W-1:`LG_CHUNK_DATA_W]) ^ (s3_kind_reg == KIND_END);
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
