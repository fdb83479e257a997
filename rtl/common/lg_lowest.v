// Lowest set bit of a mask, as a balanced tree rather than a priority chain
module lg_lowest #(
    parameter N = 256,
    parameter W = 8
) (
    input  wire [N-1:0] bits,
    output wire         found,
    output wire [W-1:0] index
);

    // Node n of the tree covers nodes 2n and 2n+1; leaves are N to 2N-1
    wire [  2*N-1:1] any;
    wire [2*N*W-1:W] place;

    genvar node;
    generate
        for (node = 0; node < N; node = node + 1) begin : g_leaf
            assign any[N+node]          = bits[node];
            assign place[(N+node)*W+:W] = node;
        end
        for (node = N - 1; node >= 1; node = node - 1) begin : g_node
            assign any[node]        = any[2*node] || any[2*node+1];
            assign place[node*W+:W] = any[2*node] ? place[2*node*W+:W] : place[(2*node+1)*W+:W];
        end
    endgenerate

    assign found = any[1];
    assign index = place[W+:W];

endmodule
