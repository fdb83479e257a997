// FP32 multiplier with round to nearest even and subnormals kept, three
// stages that move only while enable is high. Stage 1 forms two 24x12 partial
// products and the raw exponent, stage 2 sums them and picks the normalizing
// shift (left for subnormal inputs, right for a subnormal result), and stage
// 3 shifts, rounds and packs. Every NaN result is 0x7FC00000.
module lg_fp_mul_pipe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        in_valid,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire        out_valid,
    output wire [31:0] out_product
);

    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam HALF_W = 12;
    localparam PART_W = 36;
    localparam PROD_W = 48;
    localparam SEXP_W = 11;
    localparam SHIFT_W = 6;
    localparam STICKY_W = 7;
    localparam [31:0] QNAN = 32'h7FC00000;
    localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
    localparam [SEXP_W-1:0] BIAS = 11'd127;
    localparam [SHIFT_W-1:0] RIGHT_MAX = 6'd50;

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
    wire              a_zero = a_exp_zero && a_frac_zero;
    wire              b_zero = b_exp_zero && b_frac_zero;

    // Partial products and raw exponent
    wire [MANT_W-1:0] a_mant = {!a_exp_zero, in_a[22:0]};
    wire [MANT_W-1:0] b_mant = {!b_exp_zero, in_b[22:0]};
    wire [ EXP_W-1:0] a_exp = a_exp_zero ? 8'd1 : in_a[30:23];
    wire [ EXP_W-1:0] b_exp = b_exp_zero ? 8'd1 : in_b[30:23];
    wire [PART_W-1:0] part_low = a_mant * b_mant[HALF_W-1:0];
    wire [PART_W-1:0] part_high = a_mant * b_mant[MANT_W-1:HALF_W];

    reg               s1_valid_reg;
    reg  [PART_W-1:0] s1_part_low_reg;
    reg  [PART_W-1:0] s1_part_high_reg;
    reg  [SEXP_W-1:0] s1_exp_reg;
    reg               s1_sign_reg;
    reg               s1_nan_reg;
    reg               s1_inf_reg;
    reg               s1_zero_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_valid_reg <= 1'b0;
        end else if (enable) begin
            s1_valid_reg <= in_valid;
        end
    end

    always @(posedge clk) begin
        if (enable && in_valid) begin
            s1_part_low_reg  <= part_low;
            s1_part_high_reg <= part_high;
            s1_exp_reg       <= {3'b000, a_exp} + {3'b000, b_exp} - BIAS;
            s1_sign_reg      <= in_a[31] ^ in_b[31];
            s1_nan_reg       <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
            s1_inf_reg       <= a_inf || b_inf;
            s1_zero_reg      <= a_zero || b_zero;
        end
    end

    // Sum the partial products
    wire [PROD_W-1:0] product = {{HALF_W{1'b0}}, s1_part_low_reg} +
                                {s1_part_high_reg, {HALF_W{1'b0}}};
    wire [SHIFT_W-1:0] product_lzc;

    lg_fp_lzc #(
        .WIDTH      (PROD_W),
        .COUNT_WIDTH(SHIFT_W)
    ) u_product_lzc (
        .in_value (product),
        .out_count(product_lzc)
    );

    // Pick the shift. The exponent below assumes the leading one at bit 46;
    // a negative exponent shifts right into the subnormal range and a small
    // one limits the left shift so the result stays at field 0.
    wire exp_negative = s1_exp_reg[SEXP_W-1];
    wire [SEXP_W-1:0] exp_magnitude = exp_negative ? (~s1_exp_reg + 1'b1) : s1_exp_reg;
    wire left_limited = ({5'd0, product_lzc} > s1_exp_reg);
    wire [SHIFT_W-1:0] left_shift = exp_negative ? {SHIFT_W{1'b0}} :
                                    left_limited ? s1_exp_reg[SHIFT_W-1:0] : product_lzc;
    wire [SHIFT_W-1:0] right_shift = !exp_negative ? {SHIFT_W{1'b0}} :
                                     (exp_magnitude > {5'd0, RIGHT_MAX}) ? RIGHT_MAX :
                                     exp_magnitude[SHIFT_W-1:0];

    reg s2_valid_reg;
    reg [PROD_W-1:0] s2_product_reg;
    reg [SHIFT_W-1:0] s2_left_reg;
    reg [SHIFT_W-1:0] s2_right_reg;
    reg s2_right_en_reg;
    reg [SEXP_W-1:0] s2_exp_reg;
    reg s2_sign_reg;
    reg s2_nan_reg;
    reg s2_inf_reg;
    reg s2_zero_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s2_valid_reg <= 1'b0;
        end else if (enable) begin
            s2_valid_reg <= s1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (enable && s1_valid_reg) begin
            s2_product_reg  <= product;
            s2_left_reg     <= left_shift;
            s2_right_reg    <= right_shift;
            s2_right_en_reg <= exp_negative;
            s2_exp_reg      <= s1_exp_reg + 1'b1 - {5'd0, left_shift};
            s2_sign_reg     <= s1_sign_reg;
            s2_nan_reg      <= s1_nan_reg;
            s2_inf_reg      <= s1_inf_reg;
            s2_zero_reg     <= s1_zero_reg;
        end
    end

    // Normalize. Right-shifted bits below the guard position fold into sticky.
    wire [PROD_W-1:0] left_value = s2_product_reg << s2_left_reg;
    wire [PROD_W-1:0] right_value = s2_product_reg >> s2_right_reg;
    wire [STICKY_W-1:0] sticky_width = {1'b0, s2_right_reg} + 7'd23;
    wire [PROD_W-1:0] sticky_mask = ~({PROD_W{1'b1}} << sticky_width);
    wire [PROD_W-1:0] norm = s2_right_en_reg ? right_value : left_value;
    wire sticky = s2_right_en_reg ? |(s2_product_reg & sticky_mask) : |left_value[22:0];
    wire [EXP_W-1:0] field_exp = norm[PROD_W-1] ? s2_exp_reg[EXP_W-1:0] : {EXP_W{1'b0}};
    wire overflow = norm[PROD_W-1] && !s2_exp_reg[SEXP_W-1] && (s2_exp_reg >= {3'b000, EXP_MAX});

    // Round to nearest even
    wire guard = norm[23];
    wire round_up = guard && (sticky || norm[24]);
    wire [30:0] rounded = {field_exp, norm[PROD_W-2:24]} + {30'd0, round_up};

    reg [31:0] result;

    always @(*) begin
        if (s2_nan_reg) begin
            result = QNAN;
        end else if (s2_inf_reg || overflow) begin
            result = {s2_sign_reg, EXP_MAX, {FRAC_W{1'b0}}};
        end else if (s2_zero_reg) begin
            result = {s2_sign_reg, 31'd0};
        end else begin
            result = {s2_sign_reg, rounded};
        end
    end

    reg        s3_valid_reg;
    reg [31:0] s3_product_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s3_valid_reg <= 1'b0;
        end else if (enable) begin
            s3_valid_reg <= s2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (enable && s2_valid_reg) begin
            s3_product_reg <= result;
        end
    end

    assign out_valid   = s3_valid_reg;
    assign out_product = s3_product_reg;

endmodule
