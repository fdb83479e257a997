// FP32 to IEEE binary16 with round to nearest even, every NaN made 0x7E00
module lg_fp_fp32_to_fp16 (
    input  wire [31:0] in_value,
    output reg  [15:0] out_value
);

    localparam [7:0] EXP_NORMAL_MIN = 8'd113;
    localparam [7:0] EXP_OVERFLOW = 8'd143;
    localparam [7:0] EXP_SUBNORMAL_MIN = 8'd76;

    wire        sign = in_value[31];
    wire [ 7:0] exp = in_value[30:23];
    wire [22:0] frac = in_value[22:0];
    wire        nan = (exp == 8'hFF) && (frac != 23'd0);

    // Normal results: a carry out of the fraction moves into the exponent
    wire [ 4:0] normal_exp = exp[4:0] - 5'd16;
    wire        normal_up = frac[12] && ((frac[11:0] != 12'd0) || frac[13]);
    wire [14:0] normal = {normal_exp, frac[22:13]} + {14'd0, normal_up};

    // Subnormal results: the significand shifts right by 126 - exp, 14 to 50
    wire [ 5:0] shift = 6'd48 - exp[5:0];
    wire [35:0] shifted = {1'b1, frac, 12'd0} >> shift;
    wire        sub_up = shifted[25] && ((shifted[24:0] != 25'd0) || shifted[26]);
    wire [14:0] subnormal = {5'd0, shifted[35:26]} + {14'd0, sub_up};

    always @(*) begin
        if (nan) begin
            out_value = 16'h7E00;
        end else if (exp >= EXP_OVERFLOW) begin
            out_value = {sign, 15'h7C00};
        end else if (exp >= EXP_NORMAL_MIN) begin
            out_value = {sign, normal};
        end else if (exp >= EXP_SUBNORMAL_MIN) begin
            out_value = {sign, subnormal};
        end else begin
            out_value = {sign, 15'd0};
        end
    end

endmodule
