// BF16 to FP32, exact, every NaN made 0x7FC00000
module lg_fp_bf16_to_fp32 (
    input  wire [15:0] in_value,
    output wire [31:0] out_value
);

    wire nan = (in_value[14:7] == 8'hFF) && (in_value[6:0] != 7'd0);

    assign out_value = nan ? 32'h7FC00000 : {in_value, 16'h0000};

endmodule
