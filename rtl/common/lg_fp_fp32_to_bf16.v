// FP32 to BF16 with round to nearest even, every NaN made 0x7FC0
module lg_fp_fp32_to_bf16 (
    input  wire [31:0] in_value,
    output wire [15:0] out_value
);

    wire        nan = (in_value[30:23] == 8'hFF) && (in_value[22:0] != 23'd0);

    // A carry out of the fraction moves into the exponent, up to infinity
    wire        round_up = in_value[15] && ((in_value[14:0] != 15'd0) || in_value[16]);
    wire [15:0] rounded = in_value[31:16] + {15'd0, round_up};

    assign out_value = nan ? 16'h7FC0 : rounded;

endmodule
