// FP32 divider with round to nearest even and subnormals kept.
// Both significands are normalized first, then a restoring divider produces
// one quotient bit per cycle for 25 cycles, and the last cycle rounds and
// packs through lg_fp_round, which also places a tiny quotient in the subnormal
// range. A start while busy is ignored. Every NaN result is 0x7FC00000.
module lg_fp_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire        busy,
    output wire        done,
    output wire [31:0] out_quotient
);

    localparam MANT_W = 24;
    localparam LZC_W = 5;
    localparam SEXP_W = 10;
    localparam REM_W = 26;
    localparam QUOT_W = 25;
    localparam STEP_W = 5;
    localparam [STEP_W-1:0] LAST_STEP = 5'd24;
    localparam [SEXP_W-1:0] BIAS = 10'd127;
    localparam [31:0] QNAN = 32'h7FC00000;

    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_PREPARE = 2'd1;
    localparam [STATE_W-1:0] ST_DIVIDE = 2'd2;
    localparam [STATE_W-1:0] ST_ROUND = 2'd3;

    reg  [STATE_W-1:0] state_reg;
    reg  [STATE_W-1:0] state_next;
    reg  [ STEP_W-1:0] step_reg;
    reg                done_reg;
    reg  [       31:0] a_reg;
    reg  [       31:0] b_reg;
    reg  [ MANT_W-1:0] divisor_reg;
    reg  [  REM_W-1:0] rem_reg;
    reg  [ QUOT_W-1:0] quot_reg;
    reg  [ SEXP_W-1:0] exp_reg;
    reg                special_reg;
    reg  [       31:0] special_value_reg;
    reg  [       31:0] quotient_reg;

    // Operand classes
    wire               a_exp_zero = (a_reg[30:23] == 8'd0);
    wire               b_exp_zero = (b_reg[30:23] == 8'd0);
    wire               a_exp_max = (a_reg[30:23] == 8'hFF);
    wire               b_exp_max = (b_reg[30:23] == 8'hFF);
    wire               a_frac_zero = (a_reg[22:0] == 23'd0);
    wire               b_frac_zero = (b_reg[22:0] == 23'd0);
    wire               a_nan = a_exp_max && !a_frac_zero;
    wire               b_nan = b_exp_max && !b_frac_zero;
    wire               a_inf = a_exp_max && a_frac_zero;
    wire               b_inf = b_exp_max && b_frac_zero;
    wire               a_zero = a_exp_zero && a_frac_zero;
    wire               b_zero = b_exp_zero && b_frac_zero;
    wire               sign = a_reg[31] ^ b_reg[31];

    // Normalize both significands
    wire [ MANT_W-1:0] a_mant = {!a_exp_zero, a_reg[22:0]};
    wire [ MANT_W-1:0] b_mant = {!b_exp_zero, b_reg[22:0]};
    wire [  LZC_W-1:0] a_lzc;
    wire [  LZC_W-1:0] b_lzc;

    lg_fp_lzc #(
        .WIDTH      (MANT_W),
        .COUNT_WIDTH(LZC_W)
    ) u_a_lzc (
        .in_value (a_mant),
        .out_count(a_lzc)
    );

    lg_fp_lzc #(
        .WIDTH      (MANT_W),
        .COUNT_WIDTH(LZC_W)
    ) u_b_lzc (
        .in_value (b_mant),
        .out_count(b_lzc)
    );

    wire [MANT_W-1:0] a_norm = a_mant << a_lzc;
    wire [MANT_W-1:0] b_norm = b_mant << b_lzc;
    wire [SEXP_W-1:0] a_exp = {2'b00, a_exp_zero ? 8'd1 : a_reg[30:23]} - {5'd0, a_lzc};
    wire [SEXP_W-1:0] b_exp = {2'b00, b_exp_zero ? 8'd1 : b_reg[30:23]} - {5'd0, b_lzc};

    // A smaller dividend is doubled so the quotient lies in [1, 2)
    wire              a_smaller = (a_norm < b_norm);
    wire [ REM_W-1:0] dividend = a_smaller ? {1'b0, a_norm, 1'b0} : {2'b00, a_norm};
    wire [SEXP_W-1:0] quot_exp = a_exp - b_exp + BIAS - {9'd0, a_smaller};

    reg  [      31:0] special_value;
    wire              special = a_nan || b_nan || a_inf || b_inf || a_zero || b_zero;

    always @(*) begin
        if (a_nan || b_nan || (a_inf && b_inf) || (a_zero && b_zero)) begin
            special_value = QNAN;
        end else if (a_inf || b_zero) begin
            special_value = {sign, 8'hFF, 23'd0};
        end else begin
            special_value = {sign, 31'd0};
        end
    end

    // One restoring step
    wire [REM_W-1:0] rem_diff = rem_reg - {2'b00, divisor_reg};
    wire             quot_bit = !rem_diff[REM_W-1];
    wire [REM_W-1:0] rem_kept = quot_bit ? rem_diff : rem_reg;

    // Round and pack
    wire [     31:0] rounded;

    lg_fp_round u_round (
        .in_sign  (sign),
        .in_exp   (exp_reg),
        .in_sig   (quot_reg),
        .in_sticky(rem_reg != {REM_W{1'b0}}),
        .out_value(rounded)
    );

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE: begin
                if (start) begin
                    state_next = ST_PREPARE;
                end
            end
            ST_PREPARE: begin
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
                    a_reg <= in_a;
                    b_reg <= in_b;
                end
            end
            ST_PREPARE: begin
                divisor_reg       <= b_norm;
                rem_reg           <= dividend;
                exp_reg           <= quot_exp;
                special_reg       <= special;
                special_value_reg <= special_value;
            end
            ST_DIVIDE: begin
                rem_reg  <= rem_kept << 1;
                quot_reg <= {quot_reg[QUOT_W-2:0], quot_bit};
            end
            default: begin
                quotient_reg <= special_reg ? special_value_reg : rounded;
            end
        endcase
    end

    assign busy         = (state_reg != ST_IDLE);
    assign done         = done_reg;
    assign out_quotient = quotient_reg;

endmodule
