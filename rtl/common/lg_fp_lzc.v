// Leading zero count, WIDTH when the input is zero
module lg_fp_lzc #(
    parameter WIDTH       = 32,
    parameter COUNT_WIDTH = 6
) (
    input  wire [      WIDTH-1:0] in_value,
    output reg  [COUNT_WIDTH-1:0] out_count
);

    integer i;

    always @(*) begin
        out_count = WIDTH[COUNT_WIDTH-1:0];
        for (i = 0; i < WIDTH; i = i + 1) begin
            if (in_value[i]) begin
                out_count = WIDTH[COUNT_WIDTH-1:0] - 1'b1 - i[COUNT_WIDTH-1:0];
            end
        end
    end

endmodule
