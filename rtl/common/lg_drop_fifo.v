// Request FIFO in flops that drops the requests of orphan tracker entries in
// place. Slot 0 is the head, and the queue closes up behind every pop and
// drop, so an orphan never waits for the live requests ahead of it. A slot's
// orphan flag is set a cycle after entry_orphan shows its entry, and a flagged
// head is no longer offered on m_*.
module lg_drop_fifo #(
    parameter WIDTH       = 8,
    parameter DEPTH       = 4,
    parameter ADDR_W      = 2,
    parameter NUM_ENTRIES = 512,
    parameter ENTRY_W     = 9,
    parameter ENTRY_LSB   = 0,
    parameter BEATS_W     = 7,
    parameter BEATS_LSB   = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [       ADDR_W:0] count,
    input  wire [NUM_ENTRIES-1:0] entry_orphan,
    output wire                   drop_valid,
    input  wire                   drop_ready,
    output wire [    ENTRY_W-1:0] drop_entry,
    output wire [    BEATS_W-1:0] drop_beats
);

    // Flat storage, so that synthesis never infers a memory
    reg  [WIDTH*DEPTH-1:0] store_reg;
    reg  [      DEPTH-1:0] orphan_reg;
    reg  [       ADDR_W:0] count_reg;

    wire [      DEPTH-1:0] held;
    wire [      DEPTH-1:0] seen;
    wire [      DEPTH-1:0] flagged;

    genvar i;
    generate
        for (i = 0; i < DEPTH; i = i + 1) begin : g_flag
            wire [ENTRY_W-1:0] slot_entry = store_reg[i*WIDTH+ENTRY_LSB+:ENTRY_W];
            assign held[i]    = (count_reg > i);
            assign seen[i]    = orphan_reg[i] || entry_orphan[slot_entry];
            assign flagged[i] = held[i] && orphan_reg[i];
        end
    endgenerate

    // Oldest flagged slot
    reg     [ADDR_W-1:0] drop_slot;
    integer              k;
    always @(*) begin
        drop_slot = {ADDR_W{1'b0}};
        for (k = DEPTH - 1; k >= 0; k = k - 1) begin
            if (flagged[k]) begin
                drop_slot = k[ADDR_W-1:0];
            end
        end
    end

    assign drop_valid = (flagged != {DEPTH{1'b0}});
    assign drop_entry = store_reg[drop_slot*WIDTH+ENTRY_LSB+:ENTRY_W];
    assign drop_beats = store_reg[drop_slot*WIDTH+BEATS_LSB+:BEATS_W];

    assign m_valid    = held[0] && !orphan_reg[0];
    assign m_data     = store_reg[WIDTH-1:0];
    assign s_ready    = (count_reg != DEPTH[ADDR_W:0]);
    assign count      = count_reg;

    wire pop = m_valid && m_ready;
    wire drop = drop_valid && drop_ready;
    wire push = s_valid && s_ready;

    // Close up behind the pop and the drop. The head is never both, because a
    // flagged head is not offered.
    wire [DEPTH-1:0] removed = ({{(DEPTH - 1) {1'b0}}, pop})
                               | (drop ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << drop_slot) : {DEPTH{1'b0}});
    wire [ADDR_W:0] kept = count_reg - {{ADDR_W{1'b0}}, pop} - {{ADDR_W{1'b0}}, drop};

    reg [WIDTH*DEPTH-1:0] store_next;
    reg [DEPTH-1:0] orphan_next;
    integer below;
    integer j;

    always @(*) begin
        store_next  = store_reg;
        orphan_next = {DEPTH{1'b0}};
        below       = 0;
        for (j = 0; j < DEPTH; j = j + 1) begin
            if (held[j] && !removed[j]) begin
                store_next[(j-below)*WIDTH+:WIDTH] = store_reg[j*WIDTH+:WIDTH];
                orphan_next[j-below]               = seen[j];
            end
            below = below + (removed[j] ? 1 : 0);
        end
        if (push) begin
            store_next[kept[ADDR_W-1:0]*WIDTH+:WIDTH] = s_data;
            orphan_next[kept[ADDR_W-1:0]]             = entry_orphan[s_data[ENTRY_LSB+:ENTRY_W]];
        end
    end

    always @(posedge clk) begin
        store_reg <= store_next;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            orphan_reg <= {DEPTH{1'b0}};
            count_reg  <= {(ADDR_W + 1) {1'b0}};
        end else begin
            orphan_reg <= orphan_next;
            count_reg  <= kept + {{ADDR_W{1'b0}}, push};
        end
    end

endmodule
