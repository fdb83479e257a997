`include "lg_defines.vh"

// Landing chunk ring. New entries take contiguous runs at the head in lookup
// order, freed runs are marked at their first chunk in any order, and the
// tail steps over one freed run per cycle.
module lg_track_ring #(
    parameter CHUNK_W = `LG_CHUNK_W
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               alloc_valid,
    input  wire [        5:0] alloc_span,
    output wire [CHUNK_W-1:0] alloc_chunk,
    output wire [  CHUNK_W:0] free_chunks,
    input  wire               release_valid,
    input  wire [CHUNK_W-1:0] release_chunk
);

    localparam N = 1 << CHUNK_W;

    reg [CHUNK_W-1:0] head_reg;
    reg [CHUNK_W-1:0] tail_reg;
    reg [CHUNK_W:0] free_reg;
    reg [N-1:0] run_done_reg;

    wire [5:0] tail_span;

    wire step = run_done_reg[tail_reg];
    wire [CHUNK_W-1:0] tail_next = step ? tail_reg + {{(CHUNK_W - 6) {1'b0}}, tail_span} : tail_reg;

    // Both counts are formed ahead of the allocation, which only selects one
    wire [CHUNK_W:0] free_returned = free_reg + (step ? {{(CHUNK_W - 5) {1'b0}}, tail_span}
                                                          : {(CHUNK_W + 1) {1'b0}});
    wire [CHUNK_W:0] free_taken = free_returned - {{(CHUNK_W - 5) {1'b0}}, alloc_span};

    // Run length at each first chunk, read at the tail every cycle. A run is
    // freed long after its write, so the one-cycle read latency is safe.
    lg_ram_1r1w #(
        .WIDTH (6),
        .DEPTH (N),
        .ADDR_W(CHUNK_W),
        .GROUPS(1)
    ) u_span_ram (
        .clk    (clk),
        .wr_en  (alloc_valid),
        .wr_mask(1'b1),
        .wr_addr(head_reg),
        .wr_data(alloc_span),
        .rd_en  (1'b1),
        .rd_addr(tail_next),
        .rd_data(tail_span)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            head_reg     <= {CHUNK_W{1'b0}};
            tail_reg     <= {CHUNK_W{1'b0}};
            free_reg     <= N[CHUNK_W:0];
            run_done_reg <= {N{1'b0}};
        end else begin
            if (alloc_valid) begin
                head_reg <= head_reg + {{(CHUNK_W - 6) {1'b0}}, alloc_span};
            end
            tail_reg <= tail_next;
            free_reg <= alloc_valid ? free_taken : free_returned;
            if (step) begin
                run_done_reg[tail_reg] <= 1'b0;
            end
            if (release_valid) begin
                run_done_reg[release_chunk] <= 1'b1;
            end
        end
    end

    assign alloc_chunk = head_reg;
    assign free_chunks = free_reg;

endmodule
