// Round-robin arbiter with a one-hot grant; the pointer moves past the winner on advance
module lg_rr_arb #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [    N-1:0] request,
    input  wire             advance,
    output reg  [    N-1:0] grant,
    output reg  [IDX_W-1:0] grant_index,
    output wire             grant_valid
);

    reg     [IDX_W-1:0] ptr_reg;

    integer             offset;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits index the request vector
    integer             candidate;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                 found;
    reg     [IDX_W-1:0] candidate_index;

    // Search from the pointer
    always @(*) begin
        grant       = {N{1'b0}};
        grant_index = {IDX_W{1'b0}};
        found       = 1'b0;
        for (offset = 0; offset < N; offset = offset + 1) begin
            candidate = {{(32 - IDX_W) {1'b0}}, ptr_reg} + offset;
            if (candidate >= N) begin
                candidate = candidate - N;
            end
            candidate_index = candidate[IDX_W-1:0];
            if (!found && request[candidate_index]) begin
                found                  = 1'b1;
                grant[candidate_index] = 1'b1;
                grant_index            = candidate_index;
            end
        end
    end

    assign grant_valid = |request;

    always @(posedge clk) begin
        if (!rst_n) begin
            ptr_reg <= {IDX_W{1'b0}};
        end else if (advance && grant_valid) begin
            ptr_reg <= (grant_index == N[IDX_W-1:0] - 1'b1 && N != (1 << IDX_W))
                       ? {IDX_W{1'b0}} : grant_index + 1'b1;
        end
    end

endmodule
