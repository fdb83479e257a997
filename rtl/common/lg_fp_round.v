// Rounds a binary32 significand in [1, 2) to nearest even and packs it. A
// biased exponent of zero or below shifts the significand into the subnormal
// range first, and an exponent of 255 or above gives infinity.
module lg_fp_round (
    input  wire        in_sign,
    input  wire [ 9:0] in_exp,
    input  wire [24:0] in_sig,
    input  wire        in_sticky,
    output wire [31:0] out_value
);

    localparam SEXP_W = 10;
    localparam SIG_W = 25;
    localparam SHIFT_W = 5;
    localparam [SEXP_W-1:0] EXP_MAX = 10'd255;
    localparam [SEXP_W-1:0] SHIFT_CLAMP = 10'd26;

    // Shift a tiny value into the subnormal range
    wire exp_low = in_exp[SEXP_W-1] || (in_exp == {SEXP_W{1'b0}});
    wire [SEXP_W-1:0] sub_amount = 10'd1 - in_exp;
    wire [SHIFT_W-1:0] sub_shift = !exp_low ? {SHIFT_W{1'b0}} :
                                   (sub_amount > SHIFT_CLAMP) ? SHIFT_CLAMP[SHIFT_W-1:0] :
                                   sub_amount[SHIFT_W-1:0];
    wire [SIG_W-1:0] shifted = in_sig >> sub_shift;
    wire [SIG_W-1:0] lost_mask = ~({SIG_W{1'b1}} << sub_shift);

    // Round to nearest even; a carry moves into the exponent
    wire sticky = in_sticky || ((in_sig & lost_mask) != {SIG_W{1'b0}});
    wire guard = shifted[0];
    wire round_up = guard && (sticky || shifted[1]);
    wire [7:0] field_exp = shifted[SIG_W-1] ? in_exp[7:0] : 8'd0;
    wire [30:0] rounded = {field_exp, shifted[SIG_W-2:1]} + {30'd0, round_up};
    wire overflow = !in_exp[SEXP_W-1] && (in_exp >= EXP_MAX);

    assign out_value = overflow ? {in_sign, 8'hFF, 23'd0} : {in_sign, rounded};

endmodule
