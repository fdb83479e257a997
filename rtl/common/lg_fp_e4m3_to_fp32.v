// FP8 E4M3 (bias 7, no infinities, S.1111.111 is NaN) to FP32, exact
module lg_fp_e4m3_to_fp32 (
    input  wire [ 7:0] in_value,
    output reg  [31:0] out_value
);

    localparam FRAC_W = 3;
    localparam [7:0] EXP_ADJUST = 8'd120;

    wire              sign = in_value[7];
    wire [       3:0] exp = in_value[6:3];
    wire [FRAC_W-1:0] frac = in_value[2:0];
    wire [       1:0] frac_lzc;

    lg_fp_lzc #(
        .WIDTH      (FRAC_W),
        .COUNT_WIDTH(2)
    ) u_frac_lzc (
        .in_value (frac),
        .out_count(frac_lzc)
    );

    // Subnormal: the leading one becomes the hidden bit
    wire [FRAC_W-1:0] sub_frac = frac << ({1'b0, frac_lzc} + 3'd1);
    wire [       7:0] sub_exp = EXP_ADJUST - {6'd0, frac_lzc};

    always @(*) begin
        if (in_value[6:0] == 7'h7F) begin
            out_value = 32'h7FC00000;
        end else if (exp != 4'd0) begin
            out_value = {sign, {4'd0, exp} + EXP_ADJUST, frac, 20'd0};
        end else if (frac != {FRAC_W{1'b0}}) begin
            out_value = {sign, sub_exp, sub_frac, 20'd0};
        end else begin
            out_value = {sign, 31'd0};
        end
    end

endmodule
