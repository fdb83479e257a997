// FP32 maximum, NaN if either input is NaN, +0 above -0
module lg_fp_max (
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire [31:0] out_max
);

    localparam [31:0] QNAN = 32'h7FC00000;

    wire        a_nan = (in_a[30:23] == 8'hFF) && (in_a[22:0] != 23'd0);
    wire        b_nan = (in_b[30:23] == 8'hFF) && (in_b[22:0] != 23'd0);

    // Total-order keys: negatives inverted, positives above them
    wire [31:0] a_key = in_a[31] ? ~in_a : {1'b1, in_a[30:0]};
    wire [31:0] b_key = in_b[31] ? ~in_b : {1'b1, in_b[30:0]};

    assign out_max = (a_nan || b_nan) ? QNAN : (b_key > a_key) ? in_b : in_a;

endmodule
