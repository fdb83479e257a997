// One FP32 lane of the reduction datapath: weight product, accumulate and max
module lg_reduce_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] in_value,
    input  wire [31:0] in_weight,
    input  wire        acc_max,
    input  wire        acc_first,
    input  wire        acc_from_sum,
    input  wire        acc_from_hold,
    input  wire [31:0] acc_ram,
    input  wire        wr_max,
    output wire [31:0] wr_data
);

    localparam [31:0] NEG_ZERO = 32'h80000000;

    wire        product_valid;
    wire [31:0] product;
    wire        sum_valid;
    wire [31:0] sum;
    wire [31:0] max_value;
    reg  [31:0] hold_reg;
    reg  [31:0] max_reg;
    reg  [31:0] acc_value;

    // Weight product
    lg_fp_mul u_mul (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_valid),
        .in_a       (in_value),
        .in_b       (in_weight),
        .out_valid  (product_valid),
        .out_product(product)
    );

    // Accumulator operand. A first row adds -0, which leaves every value
    // unchanged, so the first row takes the same path as the rest.
    always @(*) begin
        if (acc_first) begin
            acc_value = acc_max ? product : NEG_ZERO;
        end else if (acc_from_sum) begin
            acc_value = sum;
        end else if (acc_from_hold) begin
            acc_value = hold_reg;
        end else begin
            acc_value = acc_ram;
        end
    end

    lg_fp_add u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (product_valid && !acc_max),
        .in_a     (acc_value),
        .in_b     (product),
        .out_valid(sum_valid),
        .out_sum  (sum)
    );

    lg_fp_max u_max (
        .in_a   (acc_value),
        .in_b   (product),
        .out_max(max_value)
    );

    // The RAM write of a sum lands one cycle after a read of the same word
    // may have been issued, so the sum is held one more cycle for forwarding.
    always @(posedge clk) begin
        if (sum_valid) begin
            hold_reg <= sum;
        end
        if (product_valid && acc_max) begin
            max_reg <= max_value;
        end
    end

    assign wr_data = wr_max ? max_reg : sum;

endmodule
