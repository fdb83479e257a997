// FP32 square root with round to nearest even and subnormal inputs kept.
// The significand is normalized and doubled for an odd exponent, then a
// restoring square root produces one root bit per cycle for 25 cycles and the
// last cycle rounds and packs. A start while busy is ignored. Every NaN
// result is 0x7FC00000, and -0 gives -0.
module lg_fp_sqrt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] in_a,
    output wire        busy,
    output wire        done,
    output wire [31:0] out_root
);

    localparam MANT_W = 24;
    localparam LZC_W = 5;
    localparam SEXP_W = 10;
    localparam RAD_W = 50;
    localparam ROOT_W = 25;
    localparam REM_W = 27;
    localparam STEP_W = 5;
    localparam [STEP_W-1:0] LAST_STEP = 5'd24;
    localparam [SEXP_W-1:0] BIAS = 10'd127;
    localparam [31:0] QNAN = 32'h7FC00000;

    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_PREPARE = 2'd1;
    localparam [STATE_W-1:0] ST_ROOT = 2'd2;
    localparam [STATE_W-1:0] ST_ROUND = 2'd3;

    reg  [STATE_W-1:0] state_reg;
    reg  [STATE_W-1:0] state_next;
    reg  [ STEP_W-1:0] step_reg;
    reg                done_reg;
    reg  [       31:0] a_reg;
    reg  [  RAD_W-1:0] radicand_reg;
    reg  [  REM_W-3:0] rem_reg;
    reg  [ ROOT_W-1:0] root_reg;
    reg  [        7:0] exp_reg;
    reg                special_reg;
    reg  [       31:0] special_value_reg;
    reg  [       31:0] result_reg;

    // Operand class
    wire               a_exp_zero = (a_reg[30:23] == 8'd0);
    wire               a_exp_max = (a_reg[30:23] == 8'hFF);
    wire               a_frac_zero = (a_reg[22:0] == 23'd0);
    wire               a_zero = a_exp_zero && a_frac_zero;

    reg  [       31:0] special_value;
    wire               special = a_exp_max || a_zero || a_reg[31];

    always @(*) begin
        if (a_zero) begin
            special_value = a_reg;
        end else if (a_reg[31] || !a_frac_zero) begin
            special_value = QNAN;
        end else begin
            special_value = a_reg;
        end
    end

    // Normalize, and double the significand when the unbiased exponent is odd
    wire [MANT_W-1:0] a_mant = {!a_exp_zero, a_reg[22:0]};
    wire [ LZC_W-1:0] a_lzc;

    lg_fp_lzc #(
        .WIDTH      (MANT_W),
        .COUNT_WIDTH(LZC_W)
    ) u_a_lzc (
        .in_value (a_mant),
        .out_count(a_lzc)
    );

    wire [MANT_W-1:0] a_norm = a_mant << a_lzc;
    wire [SEXP_W-1:0] unbiased = {2'b00, a_exp_zero ? 8'd1 : a_reg[30:23]} - {5'd0, a_lzc} - BIAS;
    wire              exp_odd = unbiased[0];
    wire [SEXP_W-1:0] even_exp = unbiased - {9'd0, exp_odd};
    /* verilator lint_off UNUSEDSIGNAL */
    // The root exponent always lies in 52 to 190, so the top bits are zero
    wire [SEXP_W-1:0] root_exp = {even_exp[SEXP_W-1], even_exp[SEXP_W-1:1]} + BIAS;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ RAD_W-1:0] radicand = exp_odd ? {a_norm, 26'd0} : {1'b0, a_norm, 25'd0};

    // One restoring step on the next two radicand bits. The remainder stays
    // below twice the partial root, so 25 bits hold it up to the last step,
    // whose remainder is not used.
    wire [ REM_W-1:0] rem_shifted = {rem_reg, radicand_reg[RAD_W-1:RAD_W-2]};
    wire [ REM_W-1:0] trial = {root_reg, 2'b01};
    wire [ REM_W-3:0] rem_diff = rem_shifted[REM_W-3:0] - trial[REM_W-3:0];
    wire              root_bit = (rem_shifted >= trial);

    // The root of an FP32 value is never an exact tie, so a set guard bit
    // always has a nonzero remainder below it and the sticky input is tied high.
    wire [      31:0] rounded;

    lg_fp_round u_round (
        .in_sign  (1'b0),
        .in_exp   ({2'b00, exp_reg}),
        .in_sig   (root_reg),
        .in_sticky(1'b1),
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
                state_next = ST_ROOT;
            end
            ST_ROOT: begin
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
            if (state_reg == ST_ROOT) begin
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
                end
            end
            ST_PREPARE: begin
                radicand_reg      <= radicand;
                rem_reg           <= {(REM_W - 2) {1'b0}};
                root_reg          <= {ROOT_W{1'b0}};
                exp_reg           <= root_exp[7:0];
                special_reg       <= special;
                special_value_reg <= special_value;
            end
            ST_ROOT: begin
                radicand_reg <= {radicand_reg[RAD_W-3:0], 2'b00};
                rem_reg      <= root_bit ? rem_diff : rem_shifted[REM_W-3:0];
                root_reg     <= {root_reg[ROOT_W-2:0], root_bit};
            end
            default: begin
                result_reg <= special_reg ? special_value_reg : rounded;
            end
        endcase
    end

    assign busy     = (state_reg != ST_IDLE);
    assign done     = done_reg;
    assign out_root = result_reg;

endmodule
