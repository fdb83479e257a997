// FP32 adder with round to nearest even and subnormals kept, four stages that
// move only while enable is high. Stage 1 orders the operands by magnitude,
// stage 2 aligns the smaller one with guard, round and sticky bits, stage 3
// adds and counts leading zeros, and stage 4 normalizes, rounds and packs.
// Every NaN result is 0x7FC00000.
module lg_fp_add_pipe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        in_valid,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire        out_valid,
    output wire [31:0] out_sum
);

    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam EXT_W = 27;
    localparam SUM_W = 28;
    localparam SHIFT_W = 5;
    localparam [7:0] ALIGN_MAX = 8'd26;
    localparam [31:0] QNAN = 32'h7FC00000;
    localparam [EXP_W-1:0] EXP_MAX = 8'hFF;

    // Operand classes
    wire              a_exp_zero = (in_a[30:23] == {EXP_W{1'b0}});
    wire              b_exp_zero = (in_b[30:23] == {EXP_W{1'b0}});
    wire              a_exp_max = (in_a[30:23] == EXP_MAX);
    wire              b_exp_max = (in_b[30:23] == EXP_MAX);
    wire              a_frac_zero = (in_a[22:0] == {FRAC_W{1'b0}});
    wire              b_frac_zero = (in_b[22:0] == {FRAC_W{1'b0}});
    wire              a_nan = a_exp_max && !a_frac_zero;
    wire              b_nan = b_exp_max && !b_frac_zero;
    wire              a_inf = a_exp_max && a_frac_zero;
    wire              b_inf = b_exp_max && b_frac_zero;

    // Order by magnitude
    wire              swap = (in_b[30:0] > in_a[30:0]);
    wire [ EXP_W-1:0] a_exp = a_exp_zero ? 8'd1 : in_a[30:23];
    wire [ EXP_W-1:0] b_exp = b_exp_zero ? 8'd1 : in_b[30:23];
    wire [ EXP_W-1:0] diff_ab = a_exp - b_exp;
    wire [ EXP_W-1:0] diff_ba = b_exp - a_exp;

    reg               s1_valid_reg;
    reg  [MANT_W-1:0] s1_big_mant_reg;
    reg  [MANT_W-1:0] s1_small_mant_reg;
    reg  [ EXP_W-1:0] s1_exp_reg;
    reg  [ EXP_W-1:0] s1_diff_reg;
    reg               s1_sign_reg;
    reg               s1_sub_reg;
    reg               s1_zero_sign_reg;
    reg               s1_nan_reg;
    reg               s1_inf_reg;
    reg               s1_inf_sign_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg <= 1'b0;
        end else if (enable) begin
            s1_valid_reg <= in_valid;
        end
    end

    always @(posedge clk) begin
        if (enable && in_valid) begin
            s1_big_mant_reg   <= swap ? {!b_exp_zero, in_b[22:0]} : {!a_exp_zero, in_a[22:0]};
            s1_small_mant_reg <= swap ? {!a_exp_zero, in_a[22:0]} : {!b_exp_zero, in_b[22:0]};
            s1_exp_reg        <= swap ? b_exp : a_exp;
            s1_diff_reg       <= swap ? diff_ba : diff_ab;
            s1_sign_reg       <= swap ? in_b[31] : in_a[31];
            s1_sub_reg        <= in_a[31] ^ in_b[31];
            s1_zero_sign_reg  <= in_a[31] & in_b[31];
            s1_nan_reg        <= a_nan || b_nan || (a_inf && b_inf && (in_a[31] ^ in_b[31]));
            s1_inf_reg        <= a_inf || b_inf;
            s1_inf_sign_reg   <= a_inf ? in_a[31] : in_b[31];
        end
    end

    // Align the smaller operand
    wire [SHIFT_W-1:0] align_shift = (s1_diff_reg > ALIGN_MAX) ? ALIGN_MAX[SHIFT_W-1:0] :
                                                                 s1_diff_reg[SHIFT_W-1:0];
    wire [MANT_W+ALIGN_MAX-1:0] align_wide = {s1_small_mant_reg, {ALIGN_MAX{1'b0}}} >> align_shift;
    wire [EXT_W-1:0] small_ext = {align_wide[MANT_W+ALIGN_MAX-1:MANT_W], |align_wide[MANT_W-1:0]};

    reg s2_valid_reg;
    reg [MANT_W-1:0] s2_big_mant_reg;
    reg [EXT_W-1:0] s2_small_ext_reg;
    reg [EXP_W-1:0] s2_exp_reg;
    reg s2_sign_reg;
    reg s2_sub_reg;
    reg s2_zero_sign_reg;
    reg s2_nan_reg;
    reg s2_inf_reg;
    reg s2_inf_sign_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s2_valid_reg <= 1'b0;
        end else if (enable) begin
            s2_valid_reg <= s1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (enable && s1_valid_reg) begin
            s2_big_mant_reg  <= s1_big_mant_reg;
            s2_small_ext_reg <= small_ext;
            s2_exp_reg       <= s1_exp_reg;
            s2_sign_reg      <= s1_sign_reg;
            s2_sub_reg       <= s1_sub_reg;
            s2_zero_sign_reg <= s1_zero_sign_reg;
            s2_nan_reg       <= s1_nan_reg;
            s2_inf_reg       <= s1_inf_reg;
            s2_inf_sign_reg  <= s1_inf_sign_reg;
        end
    end

    // Add or subtract, then count leading zeros
    wire [  SUM_W-1:0] big_wide = {1'b0, s2_big_mant_reg, 3'b000};
    wire [  SUM_W-1:0] small_wide = {1'b0, s2_small_ext_reg};
    wire [  SUM_W-1:0] sum = s2_sub_reg ? (big_wide - small_wide) : (big_wide + small_wide);
    wire [SHIFT_W-1:0] sum_lzc;

    lg_fp_lzc #(
        .WIDTH      (SUM_W),
        .COUNT_WIDTH(SHIFT_W)
    ) u_sum_lzc (
        .in_value (sum),
        .out_count(sum_lzc)
    );

    // The shift stops at the subnormal exponent, so a tiny sum keeps field 0.
    wire [SHIFT_W-1:0] norm_shift = ({3'b000, sum_lzc} > s2_exp_reg) ? s2_exp_reg[SHIFT_W-1:0] :
                                                                        sum_lzc;

    reg s3_valid_reg;
    reg [SUM_W-1:0] s3_sum_reg;
    reg [SHIFT_W-1:0] s3_shift_reg;
    reg [EXP_W-1:0] s3_exp_reg;
    reg s3_sign_reg;
    reg s3_zero_reg;
    reg s3_nan_reg;
    reg s3_inf_reg;
    reg s3_inf_sign_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s3_valid_reg <= 1'b0;
        end else if (enable) begin
            s3_valid_reg <= s2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (enable && s2_valid_reg) begin
            s3_sum_reg      <= sum;
            s3_shift_reg    <= norm_shift;
            s3_exp_reg      <= s2_exp_reg;
            s3_sign_reg     <= (sum == {SUM_W{1'b0}}) ? s2_zero_sign_reg : s2_sign_reg;
            s3_zero_reg     <= (sum == {SUM_W{1'b0}});
            s3_nan_reg      <= s2_nan_reg;
            s3_inf_reg      <= s2_inf_reg;
            s3_inf_sign_reg <= s2_inf_sign_reg;
        end
    end

    // Normalize
    wire [SUM_W-1:0] norm = s3_sum_reg << s3_shift_reg;
    wire [  EXP_W:0] norm_exp = {1'b0, s3_exp_reg} + 1'b1 - {4'd0, s3_shift_reg};
    wire [EXP_W-1:0] field_exp = norm[SUM_W-1] ? norm_exp[EXP_W-1:0] : {EXP_W{1'b0}};
    wire             overflow = norm[SUM_W-1] && (norm_exp >= {1'b0, EXP_MAX});

    // Round to nearest even; a carry out of the fraction moves into the exponent
    wire             guard = norm[3];
    wire             sticky = |norm[2:0];
    wire             round_up = guard && (sticky || norm[4]);
    wire [     30:0] rounded = {field_exp, norm[SUM_W-2:4]} + {30'd0, round_up};

    reg  [     31:0] result;

    always @(*) begin
        if (s3_nan_reg) begin
            result = QNAN;
        end else if (s3_inf_reg) begin
            result = {s3_inf_sign_reg, EXP_MAX, {FRAC_W{1'b0}}};
        end else if (overflow) begin
            result = {s3_sign_reg, EXP_MAX, {FRAC_W{1'b0}}};
        end else if (s3_zero_reg) begin
            result = {s3_sign_reg, 31'd0};
        end else begin
            result = {s3_sign_reg, rounded};
        end
    end

    reg        s4_valid_reg;
    reg [31:0] s4_sum_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s4_valid_reg <= 1'b0;
        end else if (enable) begin
            s4_valid_reg <= s3_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (enable && s3_valid_reg) begin
            s4_sum_reg <= result;
        end
    end

    assign out_valid = s4_valid_reg;
    assign out_sum   = s4_sum_reg;

endmodule
