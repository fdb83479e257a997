// Unsigned 8-bit integer to FP32, exact
module lg_fp_uint8_to_fp32 (
    input  wire [ 7:0] in_value,
    output wire [31:0] out_value
);

    localparam [7:0] EXP_TOP = 8'd134;

    wire [2:0] value_lzc;
    wire       value_zero = (in_value == 8'd0);

    // Counting over the top seven bits is enough for a nonzero value
    lg_fp_lzc #(
        .WIDTH      (7),
        .COUNT_WIDTH(3)
    ) u_value_lzc (
        .in_value (in_value[7:1]),
        .out_count(value_lzc)
    );

    // The leading one shifts out as the hidden bit
    wire [6:0] frac = in_value[6:0] << value_lzc;
    wire [7:0] exp = EXP_TOP - {5'd0, value_lzc};

    assign out_value = value_zero ? 32'd0 : {1'b0, exp, frac, 16'd0};

endmodule
