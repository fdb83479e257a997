`include "lg_defines.vh"

// Held picks from an entry mask. The first pick is held until it is taken,
// a second one waits behind it, and the search sees only the registered mask
// with both held picks cleared. A take or drop therefore only moves these
// registers, and a pick is still ready every cycle.
module lg_track_pick #(
    parameter ROTATE      = 0,
    parameter NUM_ENTRIES = `LG_NUM_ENTRIES,
    parameter ENTRY_W     = `LG_ENTRY_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [NUM_ENTRIES-1:0] ready,
    input  wire                   take,
    input  wire                   drop_valid,
    input  wire [    ENTRY_W-1:0] drop_entry,
    output wire                   pick_valid,
    output wire [    ENTRY_W-1:0] pick_entry
);

    localparam N = NUM_ENTRIES;
    localparam W = ENTRY_W;

    reg first_valid_reg;
    reg [W-1:0] first_entry_reg;
    reg second_valid_reg;
    reg [W-1:0] second_entry_reg;

    // Search without the held picks
    wire [N-1:0] first_bit = first_valid_reg ? ({{(N - 1) {1'b0}}, 1'b1} << first_entry_reg) : {N{1'b0}};
    wire [N-1:0] second_bit = second_valid_reg ? ({{(N - 1) {1'b0}}, 1'b1} << second_entry_reg) : {N{1'b0}};
    wire [N-1:0] candidates = ready & ~first_bit & ~second_bit;
    wire [W:0] low_search;

    lg_lowest #(
        .N(N),
        .W(W)
    ) u_low (
        .bits (candidates),
        .found(low_search[W]),
        .index(low_search[W-1:0])
    );
    wire [W:0] search;
    wire found = search[W];
    wire [W-1:0] found_entry = search[W-1:0];

    // Move up behind a take or drop
    wire first_keep = first_valid_reg && !take && !(drop_valid && (drop_entry == first_entry_reg));
    wire second_keep = second_valid_reg && !(drop_valid && (drop_entry == second_entry_reg));

    // Round robin starts above the last pick
    generate
        if (ROTATE != 0) begin : g_rotate
            reg     [W-1:0] last_reg;
            reg     [N-1:0] above;
            wire            push = found && !(first_keep && second_keep);
            integer         k;
            always @(*) begin
                for (k = 0; k < N; k = k + 1) begin
                    above[k] = (k[W-1:0] > last_reg);
                end
            end
            wire [W:0] high_search;

            lg_lowest #(
                .N(N),
                .W(W)
            ) u_high (
                .bits (candidates & above),
                .found(high_search[W]),
                .index(high_search[W-1:0])
            );
            assign search = high_search[W] ? high_search : low_search;

            always @(posedge clk) begin
                if (!rst_n) begin
                    last_reg <= {W{1'b0}};
                end else if (push) begin
                    last_reg <= found_entry;
                end
            end
        end else begin : g_lowest
            assign search = low_search;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            first_valid_reg  <= 1'b0;
            first_entry_reg  <= {W{1'b0}};
            second_valid_reg <= 1'b0;
            second_entry_reg <= {W{1'b0}};
        end else begin
            if (first_keep) begin
                if (!second_keep) begin
                    second_valid_reg <= found;
                    second_entry_reg <= found_entry;
                end
            end else if (second_keep) begin
                first_valid_reg  <= 1'b1;
                first_entry_reg  <= second_entry_reg;
                second_valid_reg <= found;
                second_entry_reg <= found_entry;
            end else begin
                first_valid_reg  <= found;
                first_entry_reg  <= found_entry;
                second_valid_reg <= 1'b0;
            end
        end
    end

    assign pick_valid = first_valid_reg;
    assign pick_entry = first_entry_reg;

endmodule
