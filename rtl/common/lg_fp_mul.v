// FP32 multiplier, three stages, round to nearest even, NaN results 0x7FC00000
module lg_fp_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire        out_valid,
    output wire [31:0] out_product
);

    lg_fp_mul_pipe u_pipe (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (1'b1),
        .in_valid   (in_valid),
        .in_a       (in_a),
        .in_b       (in_b),
        .out_valid  (out_valid),
        .out_product(out_product)
    );

endmodule
