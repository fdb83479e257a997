`include "lg_defines.vh"

// Lookup issue pipeline behind the lane arbiter. Items from the lanes pick up
// their index and weight words, go through the pad and bounds rules, get the
// row's byte offset and span, and leave as a lookup with its window slot or
// as an end-of-bag marker. The whole pipeline holds while a lookup waits for
// the tracker, and items of a lane that has ended or stopped are dropped,
// also while it holds.
module lg_index_issue #(
    parameter JOB_W     = `LG_JOB_W,
    parameter NUM_LANES = `LG_NUM_LANES,
    parameter LANE_W    = `LG_LANE_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    frame,
    input  wire [      LANE_W-1:0] frame_lane,
    input  wire [       JOB_W-1:0] frame_job,
    input  wire [ `LG_TABLE_W-1:0] frame_table,
    input  wire                    frame_gen_slot,
    input  wire [            63:0] frame_pad,
    input  wire [  `LG_ROWS_W-1:0] frame_rows,
    input  wire [             1:0] frame_oob,
    input  wire                    frame_wsum,
    input  wire                    frame_idx64,
    input  wire [             5:0] frame_base_low,
    input  wire [             5:0] frame_stride_low,
    input  wire [            12:0] frame_row_bytes,
    input  wire [   NUM_LANES-1:0] kill,
    input  wire [   NUM_LANES-1:0] lane_bank,
    output wire                    advance,
    input  wire                    s0_valid,
    input  wire [      LANE_W-1:0] s0_lane,
    input  wire                    s0_end,
    input  wire [    `LG_EC_W-1:0] s0_cause,
    input  wire [             1:0] s0_resp,
    input  wire [            15:0] s0_pos,
    input  wire [             3:0] s0_ioff,
    input  wire [             3:0] s0_woff,
    input  wire [  `LG_DATA_W-1:0] idx_rdata,
    input  wire [  `LG_DATA_W-1:0] wgt_rdata,
    output wire [   NUM_LANES-1:0] halt,
    output wire [ 2*NUM_LANES-1:0] drop,
    output wire [   NUM_LANES-1:0] emit,
    output wire [   NUM_LANES-1:0] emit_end,
    output wire [   NUM_LANES-1:0] stopped,
    output wire [   NUM_LANES-1:0] held,
    output wire                    lk_valid,
    input  wire                    lk_ready,
    output wire [       JOB_W-1:0] lk_job,
    output wire [      LANE_W-1:0] lk_lane,
    output wire                    lk_bank,
    output wire [   `LG_WIN_W-1:0] lk_slot,
    output wire [ `LG_TABLE_W-1:0] lk_table,
    output wire                    lk_gen_slot,
    output wire [   `LG_ROW_W-1:0] lk_row,
    output wire [ `LG_BEATS_W-1:0] lk_beats,
    output wire                    win_valid,
    output wire [      LANE_W-1:0] win_lane,
    output wire [   `LG_WIN_W-1:0] win_slot,
    output wire                    win_end,
    output wire [            31:0] win_weight,
    output wire [             5:0] win_offset,
    output wire [`LG_BAGLEN_W-1:0] win_count,
    output wire [    `LG_EC_W-1:0] win_cause,
    output wire [             1:0] win_resp,
    output wire [   `LG_POS_W-1:0] win_pos
);

    localparam LANES = NUM_LANES;
    localparam [31:0] FP32_ONE = 32'h3F800000;

    integer                    l;

    // Per-lane bag fields
    reg     [       JOB_W-1:0] job_reg                                       [0:LANES-1];
    reg     [ `LG_TABLE_W-1:0] table_reg                                     [0:LANES-1];
    reg     [       LANES-1:0] gen_reg;
    reg     [            63:0] pad_reg                                       [0:LANES-1];
    reg     [  `LG_ROWS_W-1:0] rows_reg                                      [0:LANES-1];
    reg     [            31:0] rows_max_reg                                  [0:LANES-1];
    reg     [             1:0] oob_reg                                       [0:LANES-1];
    reg     [       LANES-1:0] wsum_reg;
    reg     [       LANES-1:0] idx64_reg;
    reg     [             5:0] base_low_reg                                  [0:LANES-1];
    reg     [             5:0] stride_low_reg                                [0:LANES-1];
    reg     [            12:0] row_bytes_reg                                 [0:LANES-1];
    reg     [`LG_BAGLEN_W-1:0] issued_reg                                    [0:LANES-1];
    reg     [   `LG_WIN_W-1:0] slot_reg                                      [0:LANES-1];
    reg     [       LANES-1:0] dead_reg;
    reg     [       LANES-1:0] stop_reg;

    // Stage registers
    reg                        p1_valid_reg;
    reg     [      LANE_W-1:0] p1_lane_reg;
    reg                        p1_end_reg;
    reg     [    `LG_EC_W-1:0] p1_cause_reg;
    reg     [             1:0] p1_resp_reg;
    reg     [            15:0] p1_pos_reg;
    reg     [             3:0] p1_ioff_reg;
    reg     [             3:0] p1_woff_reg;

    reg                        p2_valid_reg;
    reg     [      LANE_W-1:0] p2_lane_reg;
    reg                        p2_end_reg;
    reg     [    `LG_EC_W-1:0] p2_cause_reg;
    reg     [             1:0] p2_resp_reg;
    reg     [            15:0] p2_pos_reg;
    reg     [            63:0] p2_index_reg;
    reg     [            31:0] p2_weight_reg;

    reg                        p3_valid_reg;
    reg     [      LANE_W-1:0] p3_lane_reg;
    reg                        p3_end_reg;
    reg     [    `LG_EC_W-1:0] p3_cause_reg;
    reg     [             1:0] p3_resp_reg;
    reg     [            15:0] p3_pos_reg;
    reg     [   `LG_ROW_W-1:0] p3_row_reg;
    reg     [            31:0] p3_weight_reg;

    reg                        p4_valid_reg;
    reg     [      LANE_W-1:0] p4_lane_reg;
    reg                        p4_end_reg;
    reg     [    `LG_EC_W-1:0] p4_cause_reg;
    reg     [             1:0] p4_resp_reg;
    reg     [            15:0] p4_pos_reg;
    reg     [   `LG_ROW_W-1:0] p4_row_reg;
    reg     [            31:0] p4_weight_reg;
    reg     [             5:0] p4_offset_reg;
    reg     [ `LG_BEATS_W-1:0] p4_beats_reg;

    // A row of a stopped lane is withdrawn from lk_* instead of waiting for
    // the take. The tracker front can stall behind other queues' lookups for
    // as long as their traffic lasts, and an abort must not wait for that.
    wire    [       LANES-1:0] lane_killed = stop_reg | kill;
    wire                       p4_row = p4_valid_reg && !p4_end_reg;
    wire                       p4_withdraw = p4_row && stop_reg[p4_lane_reg];
    wire                       stall = p4_row && !p4_withdraw && !lk_ready;
    assign advance = !stall;

    // Items of killed lanes leave a held pipeline
    wire p1_killed = p1_valid_reg && lane_killed[p1_lane_reg];
    wire p2_killed = p2_valid_reg && lane_killed[p2_lane_reg];

    // Stage 1: pick the index and weight words
    wire p1_idx64 = idx64_reg[p1_lane_reg];
    wire [63:0] p1_word64 = idx_rdata[p1_ioff_reg[3:1]*64+:64];
    wire [31:0] p1_word32 = idx_rdata[p1_ioff_reg*32+:32];
    wire [63:0] p1_index = p1_idx64 ? p1_word64 : {{32{p1_word32[31]}}, p1_word32};
    wire [31:0] p1_weight = wsum_reg[p1_lane_reg] ? wgt_rdata[p1_woff_reg*32+:32] : FP32_ONE;

    // Stage 2: pad and bounds rules
    wire [LANE_W-1:0] r_lane = p2_lane_reg;
    wire r_gone = dead_reg[r_lane] || stop_reg[r_lane] || kill[r_lane];
    wire r_pad = (p2_index_reg == pad_reg[r_lane]);
    wire r_neg = p2_index_reg[63];
    wire r_high = !r_neg && ({1'b0, p2_index_reg[62:0]} >= {31'd0, rows_reg[r_lane]});
    wire r_oob = r_neg || r_high;
    wire [1:0] r_mode = oob_reg[r_lane];
    wire r_skip = !p2_end_reg && (r_pad || (r_oob && (r_mode == `LG_OOB_SKIP)));
    wire r_fail = !p2_end_reg && !r_pad && r_oob && (r_mode == `LG_OOB_ERROR);
    wire r_pass = p2_valid_reg && !r_gone && !r_skip;
    wire [    `LG_ROW_W-1:0] r_row = !r_oob ? p2_index_reg[`LG_ROW_W-1:0] :
        r_neg ? {`LG_ROW_W{1'b0}} : rows_max_reg[r_lane];

    // Stage 3: byte offset and span of the row
    wire [LANE_W-1:0] s_lane = p3_lane_reg;
    wire s_gone = stop_reg[s_lane] || kill[s_lane];
    wire [5:0] s_product = p3_row_reg[5:0] * stride_low_reg[s_lane];
    wire [5:0] s_offset = base_low_reg[s_lane] + s_product;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 5:0 are the byte within the last beat
    wire [12:0] s_reach = {7'd0, s_offset} + row_bytes_reg[s_lane] + 13'd63;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (!rst_n) begin
            p1_valid_reg <= 1'b0;
            p2_valid_reg <= 1'b0;
            p3_valid_reg <= 1'b0;
            p4_valid_reg <= 1'b0;
        end else if (advance) begin
            p1_valid_reg <= s0_valid;
            p2_valid_reg <= p1_valid_reg;
            p3_valid_reg <= r_pass;
            p4_valid_reg <= p3_valid_reg && !s_gone;
        end else begin
            p1_valid_reg <= p1_valid_reg && !p1_killed;
            p2_valid_reg <= p2_valid_reg && !p2_killed;
            p3_valid_reg <= p3_valid_reg && !s_gone;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            p1_lane_reg   <= s0_lane;
            p1_end_reg    <= s0_end;
            p1_cause_reg  <= s0_cause;
            p1_resp_reg   <= s0_resp;
            p1_pos_reg    <= s0_pos;
            p1_ioff_reg   <= s0_ioff;
            p1_woff_reg   <= s0_woff;

            p2_lane_reg   <= p1_lane_reg;
            p2_end_reg    <= p1_end_reg;
            p2_cause_reg  <= p1_cause_reg;
            p2_resp_reg   <= p1_resp_reg;
            p2_pos_reg    <= p1_pos_reg;
            p2_index_reg  <= p1_index;
            p2_weight_reg <= p1_weight;

            p3_lane_reg   <= p2_lane_reg;
            p3_end_reg    <= p2_end_reg || r_fail;
            p3_cause_reg  <= r_fail ? `LG_EC_OOB : p2_cause_reg;
            p3_resp_reg   <= r_fail ? 2'd0 : p2_resp_reg;
            p3_pos_reg    <= r_fail ? p2_pos_reg : (p2_end_reg ? 16'd0 : p2_pos_reg);
            p3_row_reg    <= r_row;
            p3_weight_reg <= p2_weight_reg;

            p4_lane_reg   <= p3_lane_reg;
            p4_end_reg    <= p3_end_reg;
            p4_cause_reg  <= p3_cause_reg;
            p4_resp_reg   <= p3_resp_reg;
            p4_pos_reg    <= p3_pos_reg;
            p4_row_reg    <= p3_row_reg;
            p4_weight_reg <= p3_weight_reg;
            p4_offset_reg <= s_offset;
            p4_beats_reg  <= s_reach[12:6];
        end
    end

    // Outputs
    assign lk_valid = p4_row && !p4_withdraw;
    wire fire_row = lk_valid && lk_ready;
    wire fire = fire_row || (p4_valid_reg && p4_end_reg);

    assign lk_job      = job_reg[p4_lane_reg];
    assign lk_lane     = p4_lane_reg;
    assign lk_bank     = lane_bank[p4_lane_reg];
    assign lk_slot     = slot_reg[p4_lane_reg];
    assign lk_table    = table_reg[p4_lane_reg];
    assign lk_gen_slot = gen_reg[p4_lane_reg];
    assign lk_row      = p4_row_reg;
    assign lk_beats    = p4_beats_reg;

    assign win_valid   = fire;
    assign win_lane    = p4_lane_reg;
    assign win_slot    = slot_reg[p4_lane_reg];
    assign win_end     = p4_end_reg;
    assign win_weight  = p4_end_reg ? 32'd0 : p4_weight_reg;
    assign win_offset  = p4_end_reg ? 6'd0 : p4_offset_reg;
    assign win_count   = issued_reg[p4_lane_reg];
    assign win_cause   = p4_end_reg ? p4_cause_reg : `LG_EC_NONE;
    assign win_resp    = p4_end_reg ? p4_resp_reg : 2'd0;
    assign win_pos     = {{(`LG_POS_W - 16) {1'b0}}, p4_pos_reg};

    // Lane events. A lane loses at most three items in one cycle: those in
    // stages 2 to 4 when the pipeline moves, or in stages 1 to 3 when it holds.
    reg [  LANES-1:0] halt_mask;
    reg [2*LANES-1:0] drop_count;
    reg [  LANES-1:0] emit_mask;
    reg [  LANES-1:0] emit_end_mask;
    reg [  LANES-1:0] held_mask;
    always @(*) begin
        halt_mask     = dead_reg | stop_reg;
        drop_count    = {2 * LANES{1'b0}};
        emit_mask     = {LANES{1'b0}};
        emit_end_mask = {LANES{1'b0}};
        held_mask     = {LANES{1'b0}};
        if (!advance && p1_killed) begin
            drop_count[p1_lane_reg*2+:2] = drop_count[p1_lane_reg*2+:2] + 2'd1;
        end
        if (advance ? (p2_valid_reg && !r_pass) : p2_killed) begin
            drop_count[p2_lane_reg*2+:2] = drop_count[p2_lane_reg*2+:2] + 2'd1;
        end
        if (p3_valid_reg && s_gone) begin
            drop_count[p3_lane_reg*2+:2] = drop_count[p3_lane_reg*2+:2] + 2'd1;
        end
        if (p4_withdraw) begin
            drop_count[p4_lane_reg*2+:2] = drop_count[p4_lane_reg*2+:2] + 2'd1;
        end
        if (fire) begin
            emit_mask[p4_lane_reg]     = 1'b1;
            emit_end_mask[p4_lane_reg] = p4_end_reg;
        end
        if (p1_valid_reg) begin
            held_mask[p1_lane_reg] = 1'b1;
        end
        if (p2_valid_reg) begin
            held_mask[p2_lane_reg] = 1'b1;
        end
        if (p3_valid_reg) begin
            held_mask[p3_lane_reg] = 1'b1;
        end
        if (p4_valid_reg) begin
            held_mask[p4_lane_reg] = 1'b1;
        end
    end
    assign halt     = halt_mask;
    assign drop     = drop_count;
    assign emit     = emit_mask;
    assign emit_end = emit_end_mask;
    assign stopped  = stop_reg;
    assign held     = held_mask;

    // Per-lane state
    always @(posedge clk) begin
        if (!rst_n) begin
            dead_reg <= {LANES{1'b0}};
            stop_reg <= {LANES{1'b0}};
        end else begin
            for (l = 0; l < LANES; l = l + 1) begin
                if (frame && (frame_lane == l[LANE_W-1:0])) begin
                    dead_reg[l] <= 1'b0;
                    stop_reg[l] <= 1'b0;
                end else begin
                    if (kill[l]) begin
                        stop_reg[l] <= 1'b1;
                    end
                    if (advance && r_pass && r_fail && (p2_lane_reg == l[LANE_W-1:0])) begin
                        dead_reg[l] <= 1'b1;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        for (l = 0; l < LANES; l = l + 1) begin
            if (frame && (frame_lane == l[LANE_W-1:0])) begin
                issued_reg[l] <= {`LG_BAGLEN_W{1'b0}};
                slot_reg[l]   <= {`LG_WIN_W{1'b0}};
            end else begin
                if (fire_row && (p4_lane_reg == l[LANE_W-1:0])) begin
                    issued_reg[l] <= issued_reg[l] + 1'b1;
                end
                if (fire && (p4_lane_reg == l[LANE_W-1:0])) begin
                    slot_reg[l] <= slot_reg[l] + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (frame) begin
            job_reg[frame_lane]        <= frame_job;
            table_reg[frame_lane]      <= frame_table;
            gen_reg[frame_lane]        <= frame_gen_slot;
            pad_reg[frame_lane]        <= frame_pad;
            rows_reg[frame_lane]       <= frame_rows;
            rows_max_reg[frame_lane]   <= frame_rows[`LG_ROW_W-1:0] - 1'b1;
            oob_reg[frame_lane]        <= frame_oob;
            wsum_reg[frame_lane]       <= frame_wsum;
            idx64_reg[frame_lane]      <= frame_idx64;
            base_low_reg[frame_lane]   <= frame_base_low;
            stride_low_reg[frame_lane] <= frame_stride_low;
            row_bytes_reg[frame_lane]  <= frame_row_bytes;
        end
    end

endmodule
