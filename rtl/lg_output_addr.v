// Result address of a framed bag, out_base + bag * out_stride, in four stages
module lg_output_addr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [ 2:0] in_lane,
    input  wire [31:0] in_bag,
    input  wire [31:0] in_stride,
    input  wire [63:0] in_base,
    output wire        out_valid,
    output wire [ 2:0] out_lane,
    output wire [63:0] out_addr
);

    reg        s0_valid_reg;
    reg [ 2:0] s0_lane_reg;
    reg [31:0] s0_bag_reg;
    reg [31:0] s0_stride_reg;
    reg [63:0] s0_base_reg;
    reg        s1_valid_reg;
    reg [ 2:0] s1_lane_reg;
    reg [63:0] s1_base_reg;
    reg [31:0] s1_low_reg;
    reg [31:0] s1_mid_a_reg;
    reg [31:0] s1_mid_b_reg;
    reg [31:0] s1_high_reg;
    reg        s2_valid_reg;
    reg [ 2:0] s2_lane_reg;
    reg [63:0] s2_base_reg;
    reg [63:0] s2_product_reg;
    reg        s3_valid_reg;
    reg [ 2:0] s3_lane_reg;
    reg [63:0] s3_addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s0_valid_reg <= 1'b0;
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
            s3_valid_reg <= 1'b0;
        end else begin
            s0_valid_reg <= in_valid;
            s1_valid_reg <= s0_valid_reg;
            s2_valid_reg <= s1_valid_reg;
            s3_valid_reg <= s2_valid_reg;
        end
    end

    // The job fields come through a wide mux, so they are registered before
    // the multiply.
    always @(posedge clk) begin
        s0_lane_reg   <= in_lane;
        s0_bag_reg    <= in_bag;
        s0_stride_reg <= in_stride;
        s0_base_reg   <= in_base;
    end

    // Four 16 x 16 partial products
    always @(posedge clk) begin
        s1_lane_reg  <= s0_lane_reg;
        s1_base_reg  <= s0_base_reg;
        s1_low_reg   <= s0_bag_reg[15:0] * s0_stride_reg[15:0];
        s1_mid_a_reg <= s0_bag_reg[15:0] * s0_stride_reg[31:16];
        s1_mid_b_reg <= s0_bag_reg[31:16] * s0_stride_reg[15:0];
        s1_high_reg  <= s0_bag_reg[31:16] * s0_stride_reg[31:16];
    end

    // Sum, then the base add in its own stage
    always @(posedge clk) begin
        s2_lane_reg <= s1_lane_reg;
        s2_base_reg <= s1_base_reg;
        s2_product_reg <= {32'd0, s1_low_reg} + {15'd0, {1'b0, s1_mid_a_reg} + {1'b0, s1_mid_b_reg}, 16'd0} +
                          {s1_high_reg, 32'd0};
        s3_lane_reg <= s2_lane_reg;
        s3_addr_reg <= s2_base_reg + s2_product_reg;
    end

    assign out_valid = s3_valid_reg;
    assign out_lane  = s3_lane_reg;
    assign out_addr  = s3_addr_reg;

endmodule
