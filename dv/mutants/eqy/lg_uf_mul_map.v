// Maps the 24 x 12 multipliers of lg_fp_mul_pipe onto lg_uf_mul_24x12
(* techmap_celltype = "$mul" *)
module lg_uf_mul_map (
    A,
    B,
    Y
);
    parameter A_SIGNED = 0;
    parameter B_SIGNED = 0;
    parameter A_WIDTH = 1;
    parameter B_WIDTH = 1;
    parameter Y_WIDTH = 1;

    input wire [A_WIDTH-1:0] A;
    input wire [B_WIDTH-1:0] B;
    output wire [Y_WIDTH-1:0] Y;

    generate
        if (!A_SIGNED && !B_SIGNED && A_WIDTH == 24 && B_WIDTH == 12 && Y_WIDTH == 36) begin : g_uf
            lg_uf_mul_24x12 _TECHMAP_REPLACE_ (
                .a(A),
                .b(B),
                .y(Y)
            );
        end else begin : g_keep
            wire _TECHMAP_FAIL_ = 1'b1;
        end
    endgenerate
endmodule
