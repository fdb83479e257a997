// Partial products as one uninterpreted function of their operands
(* smtlib2_module *)
module lg_uf_mul_24x12 (
    input  wire [23:0] a,
    input  wire [11:0] b,
    (* smtlib2_comb_expr = "(lg_uf_mul_24x12 a b)" *)
    output wire [35:0] y
);
endmodule
