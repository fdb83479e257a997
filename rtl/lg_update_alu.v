`include "lg_defines.vh"

// Row arithmetic of the update unit in 16 FP32 lanes: w = RNE(w - RNE(m * g)).
// A row chunk is held in one register and issued as up to four words of 16
// lanes, one per cycle. Each word reads its gradient word (bank = word within
// the group), goes through the three-stage multiplier and the four-stage
// adder, and its result is written back over the gradient word. The whole
// pipeline holds while the result's bank is taken by a gradient beat, and the
// stalled word keeps re-reading its gradient so that the read data stays valid.
module lg_update_alu (
    input  wire                         clk,
    input  wire                         rst_n,
    // Chunks of rows whose slot has its step factor
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [      `LG_USLOT_W-1:0] in_slot,
    input  wire [      `LG_GROUP_W-1:0] in_group,
    input  wire [        `LG_LANES-1:0] in_mask,
    input  wire                         in_last,
    input  wire [  `LG_LANE_DATA_W-1:0] in_data,
    input  wire [`LG_NUM_USLOTS*32-1:0] slot_step,
    // A slot forgets its words in flight
    input  wire [   `LG_NUM_USLOTS-1:0] kill_mask,
    // Gradient reads
    output wire                         rd_valid,
    output wire [                  1:0] rd_bank,
    output wire [                  6:0] rd_addr,
    input  wire [     4*`LG_DATA_W-1:0] rd_data,
    // Result writes, one port per bank
    output wire [                  3:0] res_valid,
    output wire [              4*7-1:0] res_addr,
    output wire [  4*`LG_UPD_LANES-1:0] res_mask,
    output wire [     4*`LG_DATA_W-1:0] res_data,
    input  wire [                  3:0] res_ready,
    // Last word of a row written
    output wire                         done_valid,
    output wire [      `LG_USLOT_W-1:0] done_slot
);

    localparam WORDS = 4;
    localparam LANE_W = 32;
    localparam MUL_STAGES = 3;
    localparam ADD_STAGES = 4;
    localparam CTRL_W = `LG_USLOT_W + 2 + 7 + `LG_UPD_LANES + 1;

    integer i;
    genvar l;

    // Held chunk
    reg                        chunk_valid_reg;
    reg  [    `LG_USLOT_W-1:0] chunk_slot_reg;
    reg  [    `LG_GROUP_W-1:0] chunk_group_reg;
    reg  [      `LG_LANES-1:0] chunk_mask_reg;
    reg                        chunk_last_reg;
    reg  [`LG_LANE_DATA_W-1:0] chunk_data_reg;
    reg  [          WORDS-1:0] chunk_issued_reg;

    wire [          WORDS-1:0] word_live;
    wire [          WORDS-1:0] word_pending;

    generate
        for (l = 0; l < WORDS; l = l + 1) begin : g_word
            assign word_live[l] = |chunk_mask_reg[l*`LG_UPD_LANES+:`LG_UPD_LANES];
        end
    endgenerate

    assign word_pending = chunk_valid_reg ? (word_live & ~chunk_issued_reg) : {WORDS{1'b0}};

    // Lowest pending word, and whether it is the chunk's last
    reg [1:0] issue_word;
    reg       issue_final;

    always @(*) begin
        issue_word  = 2'd0;
        issue_final = 1'b1;
        for (i = WORDS - 1; i >= 0; i = i - 1) begin
            if (word_pending[i]) begin
                issue_word = i[1:0];
            end
        end
        for (i = 0; i < WORDS; i = i + 1) begin
            if (word_pending[i] && (i[1:0] > issue_word)) begin
                issue_final = 1'b0;
            end
        end
    end

    // Pipeline state
    reg s1_valid_reg;
    reg [CTRL_W-1:0] s1_ctrl_reg;
    reg [`LG_DATA_W-1:0] s1_row_reg;
    reg s2_valid_reg;
    reg [CTRL_W-1:0] s2_ctrl_reg;
    reg [`LG_DATA_W-1:0] s2_row_reg;
    reg [`LG_DATA_W-1:0] s2_grad_reg;
    reg [31:0] s2_step_reg;
    reg [MUL_STAGES-1:0] mul_valid_reg;
    reg [CTRL_W-1:0] mul_ctrl_reg[0:MUL_STAGES-1];
    reg [`LG_DATA_W-1:0] mul_row_reg[0:MUL_STAGES-1];
    reg [ADD_STAGES-1:0] add_valid_reg;
    reg [CTRL_W-1:0] add_ctrl_reg[0:ADD_STAGES-1];

    wire [`LG_DATA_W-1:0] product;
    wire [`LG_DATA_W-1:0] sum;
    wire [`LG_UPD_LANES-1:0] lane_valid;

    // Control fields: slot, bank, address, lane mask, last word of the row
    wire [`LG_USLOT_W-1:0] s1_slot = s1_ctrl_reg[CTRL_W-1-:`LG_USLOT_W];
    wire [1:0] s1_bank = s1_ctrl_reg[CTRL_W-1-`LG_USLOT_W-:2];
    wire [6:0] s1_addr = s1_ctrl_reg[CTRL_W-1-`LG_USLOT_W-2-:7];

    // Stages that hold a word of the killed slot
    wire stage_match_s2 = kill_mask[s2_ctrl_reg[CTRL_W-1-:`LG_USLOT_W]];
    wire [MUL_STAGES-1:0] stage_match_mul;
    wire [ADD_STAGES-1:0] stage_match_add;

    generate
        for (l = 0; l < MUL_STAGES; l = l + 1) begin : g_match_mul
            assign stage_match_mul[l] = kill_mask[mul_ctrl_reg[l][CTRL_W-1-:`LG_USLOT_W]];
        end
        for (l = 0; l < ADD_STAGES; l = l + 1) begin : g_match_add
            assign stage_match_add[l] = kill_mask[add_ctrl_reg[l][CTRL_W-1-:`LG_USLOT_W]];
        end
    endgenerate

    wire [CTRL_W-1:0] out_ctrl = add_ctrl_reg[ADD_STAGES-1];
    wire [`LG_USLOT_W-1:0] out_slot = out_ctrl[CTRL_W-1-:`LG_USLOT_W];
    wire out_kill = kill_mask[out_slot];
    wire out_valid = add_valid_reg[ADD_STAGES-1] && (&lane_valid) && !out_kill;
    wire [1:0] out_bank = out_ctrl[CTRL_W-1-`LG_USLOT_W-:2];

    // A result whose bank is taken by a gradient beat waits in that bank's
    // pending register, and the pipeline holds only when that is still full
    reg [3:0] pending_valid_reg;
    wire advance = !(out_valid && pending_valid_reg[out_bank] && !res_ready[out_bank]);

    wire issue = advance && (word_pending != {WORDS{1'b0}});
    wire [CTRL_W-1:0] issue_ctrl = {
        chunk_slot_reg,
        issue_word,
        chunk_slot_reg,
        chunk_group_reg,
        chunk_mask_reg[issue_word*`LG_UPD_LANES+:`LG_UPD_LANES],
        chunk_last_reg && issue_final
    };

    // A new chunk is taken in the cycle the held one issues its last word
    assign in_ready = !chunk_valid_reg || (issue && issue_final && !kill_mask[chunk_slot_reg]);

    always @(posedge clk) begin
        if (!rst_n) begin
            chunk_valid_reg  <= 1'b0;
            chunk_issued_reg <= {WORDS{1'b0}};
        end else if (in_valid && in_ready) begin
            chunk_valid_reg  <= 1'b1;
            chunk_issued_reg <= {WORDS{1'b0}};
        end else if (kill_mask[chunk_slot_reg] && chunk_valid_reg) begin
            chunk_valid_reg <= 1'b0;
        end else if (issue) begin
            chunk_issued_reg[issue_word] <= 1'b1;
            if (issue_final) begin
                chunk_valid_reg <= 1'b0;
            end
        end
        if (in_valid && in_ready) begin
            chunk_slot_reg  <= in_slot;
            chunk_group_reg <= in_group;
            chunk_mask_reg  <= in_mask;
            chunk_last_reg  <= in_last;
            chunk_data_reg  <= in_data;
        end
    end

    // Issue and gradient read; a held word re-reads its address
    assign rd_valid = issue || s1_valid_reg;
    assign rd_bank  = (issue || !s1_valid_reg) ? issue_word : s1_bank;
    assign rd_addr  = (issue || !s1_valid_reg) ? {chunk_slot_reg, chunk_group_reg} : s1_addr;

    // Valid bits after the move, with the killed slot's words dropped
    reg                  s1_valid_next;
    reg                  s2_valid_next;
    reg [MUL_STAGES-1:0] mul_valid_next;
    reg [ADD_STAGES-1:0] add_valid_next;

    always @(*) begin
        if (advance) begin
            s1_valid_next = issue && !(kill_mask[chunk_slot_reg]);
            s2_valid_next = s1_valid_reg && !(kill_mask[s1_slot]);
            mul_valid_next = {mul_valid_reg[MUL_STAGES-2:0], s2_valid_reg} &
                ~{stage_match_mul[MUL_STAGES-2:0], stage_match_s2};
            add_valid_next = {add_valid_reg[ADD_STAGES-2:0], mul_valid_reg[MUL_STAGES-1]} &
                ~{stage_match_add[ADD_STAGES-2:0], stage_match_mul[MUL_STAGES-1]};
        end else begin
            s1_valid_next  = s1_valid_reg && !(kill_mask[s1_slot]);
            s2_valid_next  = s2_valid_reg && !stage_match_s2;
            mul_valid_next = mul_valid_reg & ~stage_match_mul;
            add_valid_next = add_valid_reg & ~stage_match_add;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg  <= 1'b0;
            s2_valid_reg  <= 1'b0;
            mul_valid_reg <= {MUL_STAGES{1'b0}};
            add_valid_reg <= {ADD_STAGES{1'b0}};
        end else begin
            s1_valid_reg  <= s1_valid_next;
            s2_valid_reg  <= s2_valid_next;
            mul_valid_reg <= mul_valid_next;
            add_valid_reg <= add_valid_next;
        end
    end

    // Payload
    always @(posedge clk) begin
        if (advance) begin
            s1_ctrl_reg     <= issue_ctrl;
            s1_row_reg      <= chunk_data_reg[issue_word*`LG_DATA_W+:`LG_DATA_W];
            s2_ctrl_reg     <= s1_ctrl_reg;
            s2_row_reg      <= s1_row_reg;
            s2_grad_reg     <= rd_data[s1_bank*`LG_DATA_W+:`LG_DATA_W];
            s2_step_reg     <= slot_step[s1_slot*32+:32];
            mul_ctrl_reg[0] <= s2_ctrl_reg;
            mul_row_reg[0]  <= s2_row_reg;
            for (i = 1; i < MUL_STAGES; i = i + 1) begin
                mul_ctrl_reg[i] <= mul_ctrl_reg[i-1];
                mul_row_reg[i]  <= mul_row_reg[i-1];
            end
            add_ctrl_reg[0] <= mul_ctrl_reg[MUL_STAGES-1];
            for (i = 1; i < ADD_STAGES; i = i + 1) begin
                add_ctrl_reg[i] <= add_ctrl_reg[i-1];
            end
        end
    end

    // 16 lanes of multiply then subtract
    generate
        for (l = 0; l < `LG_UPD_LANES; l = l + 1) begin : g_lane
            wire        mul_out_valid;
            wire [31:0] lane_product = product[l*LANE_W+:LANE_W];

            lg_fp_mul_pipe u_mul (
                .clk        (clk),
                .rst_n      (rst_n),
                .enable     (advance),
                .in_valid   (s2_valid_reg),
                .in_a       (s2_step_reg),
                .in_b       (s2_grad_reg[l*LANE_W+:LANE_W]),
                .out_valid  (mul_out_valid),
                .out_product(product[l*LANE_W+:LANE_W])
            );

            lg_fp_add_pipe u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .enable   (advance),
                .in_valid (mul_out_valid),
                .in_a     (mul_row_reg[MUL_STAGES-1][l*LANE_W+:LANE_W]),
                .in_b     ({~lane_product[31], lane_product[30:0]}),
                .out_valid(lane_valid[l]),
                .out_sum  (sum[l*LANE_W+:LANE_W])
            );
        end
    endgenerate

    // Result write-back
    reg  [              6:0] pending_addr_reg                               [0:3];
    reg  [`LG_UPD_LANES-1:0] pending_mask_reg                               [0:3];
    reg  [   `LG_DATA_W-1:0] pending_data_reg                               [0:3];
    wire [              6:0] out_addr = out_ctrl[CTRL_W-1-`LG_USLOT_W-2-:7];
    wire [`LG_UPD_LANES-1:0] out_mask = out_ctrl[`LG_UPD_LANES:1];
    wire                     out_last = out_ctrl[0];

    genvar b;
    generate
        for (b = 0; b < 4; b = b + 1) begin : g_bank
            wire       out_here = out_valid && advance && (out_bank == b);
            wire [2:0] pending_slot = pending_addr_reg[b][6:4];
            wire       pending_live = pending_valid_reg[b] && !kill_mask[pending_slot];
            wire       direct = out_here && !pending_live;

            assign res_valid[b] = pending_live || direct;
            assign res_addr[b*7+:7] = pending_live ? pending_addr_reg[b] : out_addr;
            assign res_mask[b*`LG_UPD_LANES+:`LG_UPD_LANES] = pending_live ? pending_mask_reg[b] :
                out_mask;
            assign res_data[b*`LG_DATA_W+:`LG_DATA_W] = pending_live ? pending_data_reg[b] : sum;

            always @(posedge clk) begin
                if (!rst_n) begin
                    pending_valid_reg[b] <= 1'b0;
                end else if (pending_live && res_ready[b]) begin
                    pending_valid_reg[b] <= out_here;
                end else if (!pending_live) begin
                    pending_valid_reg[b] <= out_here && !res_ready[b];
                end
                if (out_here && (pending_live || !res_ready[b])) begin
                    pending_addr_reg[b] <= out_addr;
                    pending_mask_reg[b] <= out_mask;
                    pending_data_reg[b] <= sum;
                end
            end
        end
    endgenerate

    // A row is done once its last word has left the pipeline and no word of
    // its slot still waits in a pending register
    reg     [`LG_NUM_USLOTS-1:0] finishing_reg;
    reg     [`LG_NUM_USLOTS-1:0] slot_pending;
    integer                      k;

    always @(*) begin
        slot_pending = {`LG_NUM_USLOTS{1'b0}};
        for (k = 0; k < 4; k = k + 1) begin
            if (pending_valid_reg[k]) begin
                slot_pending[pending_addr_reg[k][6:4]] = 1'b1;
            end
        end
    end

    wire [`LG_NUM_USLOTS-1:0] finish_ready = finishing_reg & ~slot_pending;
    reg  [   `LG_USLOT_W-1:0] finish_pick;

    always @(*) begin
        finish_pick = {`LG_USLOT_W{1'b0}};
        for (k = `LG_NUM_USLOTS - 1; k >= 0; k = k - 1) begin
            if (finish_ready[k]) begin
                finish_pick = k[`LG_USLOT_W-1:0];
            end
        end
    end

    reg [`LG_NUM_USLOTS-1:0] finishing_next;

    always @(*) begin
        finishing_next = finishing_reg;
        if (finish_ready != {`LG_NUM_USLOTS{1'b0}}) begin
            finishing_next[finish_pick] = 1'b0;
        end
        if (out_valid && advance && out_last) begin
            finishing_next[out_slot] = 1'b1;
        end
    end

    reg                   done_valid_reg;
    reg [`LG_USLOT_W-1:0] done_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            finishing_reg  <= {`LG_NUM_USLOTS{1'b0}};
            done_valid_reg <= 1'b0;
            done_slot_reg  <= {`LG_USLOT_W{1'b0}};
        end else begin
            done_valid_reg <= (finish_ready != {`LG_NUM_USLOTS{1'b0}}) && !kill_mask[finish_pick];
            done_slot_reg  <= finish_pick;
            finishing_reg  <= finishing_next & ~kill_mask;
        end
    end

    assign done_valid = done_valid_reg;
    assign done_slot  = done_slot_reg;

endmodule
