// IEEE binary16 to FP32, exact, every NaN made 0x7FC00000
module lg_fp_fp16_to_fp32 (
    input  wire [15:0] in_value,
    output reg  [31:0] out_value
);

    localparam FRAC_W = 10;
    localparam [7:0] EXP_ADJUST = 8'd112;

    wire              sign = in_value[15];
    wire [       4:0] exp = in_value[14:10];
    wire [FRAC_W-1:0] frac = in_value[9:0];
    wire [       3:0] frac_lzc;

    lg_fp_lzc #(
        .WIDTH      (FRAC_W),
        .COUNT_WIDTH(4)
    ) u_frac_lzc (
        .in_value (frac),
        .out_count(frac_lzc)
    );

    // Subnormal: the leading one becomes the hidden bit
    wire [FRAC_W-1:0] sub_frac = frac << (frac_lzc + 1'b1);
    wire [       7:0] sub_exp = EXP_ADJUST - {4'd0, frac_lzc};

    always @(*) begin
        if (exp == 5'h1F) begin
            out_value = (frac != {FRAC_W{1'b0}}) ? 32'h7FC00000 : {sign, 8'hFF, 23'd0};
        end else if (exp != 5'd0) begin
            out_value = {sign, {3'b000, exp} + EXP_ADJUST, frac, 13'd0};
        end else if (frac != {FRAC_W{1'b0}}) begin
            out_value = {sign, sub_exp, sub_frac, 13'd0};
        end else begin
            out_value = {sign, 31'd0};
        end
    end

endmodule
