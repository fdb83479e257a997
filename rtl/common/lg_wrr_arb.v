// Weighted round-robin arbiter. The current holder keeps the grant for up to
// its weight in grants per round while it keeps requesting; then the grant
// moves round robin to the next requester, whose credit is reloaded.
module lg_wrr_arb #(
    parameter N        = 16,
    parameter IDX_W    = 4,
    parameter WEIGHT_W = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [         N-1:0] request,
    input  wire [N*WEIGHT_W-1:0] weight,
    input  wire                  advance,
    output wire [         N-1:0] grant,
    output wire [     IDX_W-1:0] grant_index,
    output wire                  grant_valid
);

    reg [IDX_W-1:0] holder_reg;
    reg [WEIGHT_W-1:0] credit_reg;
    reg holding_reg;

    wire [N-1:0] rr_grant;
    wire [IDX_W-1:0] rr_index;
    wire rr_valid;

    wire keep = holding_reg && request[holder_reg] && (credit_reg != {WEIGHT_W{1'b0}});

    // Next requester after the holder
    lg_rr_arb #(
        .N    (N),
        .IDX_W(IDX_W)
    ) u_rr (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (advance && !keep),
        .grant      (rr_grant),
        .grant_index(rr_index),
        .grant_valid(rr_valid)
    );

    assign grant_index = keep ? holder_reg : rr_index;
    assign grant       = keep ? ({{(N - 1) {1'b0}}, 1'b1} << holder_reg) : rr_grant;
    assign grant_valid = keep || rr_valid;

    wire [WEIGHT_W-1:0] new_weight = weight[rr_index*WEIGHT_W+:WEIGHT_W];

    always @(posedge clk) begin
        if (!rst_n) begin
            holder_reg  <= {IDX_W{1'b0}};
            credit_reg  <= {WEIGHT_W{1'b0}};
            holding_reg <= 1'b0;
        end else if (advance && grant_valid) begin
            if (keep) begin
                credit_reg <= credit_reg - 1'b1;
            end else begin
                holder_reg <= rr_index;
                holding_reg <= 1'b1;
                // A weight of zero is treated as one
                credit_reg  <= (new_weight == {WEIGHT_W{1'b0}}) ? {WEIGHT_W{1'b0}}
                                                               : new_weight - 1'b1;
            end
        end
    end

endmodule
