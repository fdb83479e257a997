// FP32 reciprocal of an unsigned integer count, rounded to nearest even.
// The count is normalized so its leading one sits at bit 16, then a restoring
// divider produces one quotient bit per cycle for 26 cycles and the last cycle
// rounds and packs. A start while busy is ignored, and a count of zero gives
// +Inf.
module lg_fp_recip (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [16:0] in_count,
    output wire        busy,
    output wire        done,
    output wire [31:0] out_recip
);

    localparam COUNT_W = 17;
    localparam LZC_W = 5;
    localparam REM_W = 19;
    localparam QUOT_W = 26;
    localparam STEP_W = 5;
    localparam [STEP_W-1:0] LAST_STEP = 5'd25;
    localparam [7:0] EXP_BASE = 8'd110;
    localparam [31:0] POS_INF = 32'h7F800000;
    localparam [REM_W-1:0] REM_ONE = 19'h10000;

    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_NORM = 2'd1;
    localparam [STATE_W-1:0] ST_DIVIDE = 2'd2;
    localparam [STATE_W-1:0] ST_ROUND = 2'd3;

    reg  [STATE_W-1:0] state_reg;
    reg  [STATE_W-1:0] state_next;
    reg  [ STEP_W-1:0] step_reg;
    reg                done_reg;
    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] divisor_reg;
    reg  [  LZC_W-1:0] lzc_reg;
    reg  [  REM_W-1:0] rem_reg;
    reg  [ QUOT_W-1:0] quot_reg;
    reg  [       31:0] recip_reg;

    wire [  LZC_W-1:0] count_lzc;

    lg_fp_lzc #(
        .WIDTH      (COUNT_W),
        .COUNT_WIDTH(LZC_W)
    ) u_count_lzc (
        .in_value (count_reg),
        .out_count(count_lzc)
    );

    // One restoring step
    wire [REM_W-1:0] rem_diff = rem_reg - {2'b00, divisor_reg};
    wire             quot_bit = !rem_diff[REM_W-1];
    wire [REM_W-1:0] rem_kept = quot_bit ? rem_diff : rem_reg;

    // Round; a power of two has its leading one in the first quotient bit
    wire             exact_power = quot_reg[QUOT_W-1];
    wire [     22:0] frac = exact_power ? quot_reg[QUOT_W-2:2] : quot_reg[QUOT_W-3:1];
    wire             guard = exact_power ? quot_reg[1] : quot_reg[0];
    wire             sticky = (exact_power && quot_reg[0]) || (rem_reg != {REM_W{1'b0}});
    wire             round_up = guard && (sticky || frac[0]);
    wire [      7:0] exp = EXP_BASE + {3'b000, lzc_reg} + {7'd0, exact_power};
    wire [     30:0] rounded = {exp, frac} + {30'd0, round_up};

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    state_next = ST_NORM;
                end
            end
            ST_NORM: begin
                state_next = ST_DIVIDE;
            end
            ST_DIVIDE: begin
                if (step_reg == LAST_STEP) begin
                    state_next = ST_ROUND;
                end
            end
            default: begin
                state_next = ST_IDLE;
            end
        endcase
    end

    // Control
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
            step_reg  <= {STEP_W{1'b0}};
            done_reg  <= 1'b0;
        end else begin
            state_reg <= state_next;
            done_reg  <= (state_reg == ST_ROUND);
            if (state_reg == ST_DIVIDE) begin
                step_reg <= step_reg + 1'b1;
            end else begin
                step_reg <= {STEP_W{1'b0}};
            end
        end
    end

    // Datapath
    always @(posedge clk) begin
        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    count_reg <= in_count;
                end
            end
            ST_NORM: begin
                divisor_reg <= count_reg << count_lzc;
                lzc_reg     <= count_lzc;
                rem_reg     <= REM_ONE;
            end
            ST_DIVIDE: begin
                rem_reg  <= rem_kept << 1;
                quot_reg <= {quot_reg[QUOT_W-2:0], quot_bit};
            end
            default: begin
                recip_reg <= (count_reg == {COUNT_W{1'b0}}) ? POS_INF : {1'b0, rounded};
            end
        endcase
    end

    assign busy      = (state_reg != ST_IDLE);
    assign done      = done_reg;
    assign out_recip = recip_reg;

endmodule
