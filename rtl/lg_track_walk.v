`include "lg_defines.vh"

// Waiter walk. A landed entry's list is followed from its head through the
// next-pointer RAM at one waiter per cycle, and the next entry's head is read
// while the last waiter of the current one is sent, so back-to-back walks
// have no gap.
module lg_track_walk #(
    parameter NUM_ENTRIES = `LG_NUM_ENTRIES,
    parameter ENTRY_W     = `LG_ENTRY_W,
    parameter NUM_WAITERS = `LG_NUM_LANES * 2 * `LG_WIN_SLOTS + `LG_NUM_USLOTS,
    parameter CHUNK_W     = `LG_CHUNK_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // List writes from T3
    input  wire                      head_wr_valid,
    input  wire [       ENTRY_W-1:0] head_wr_entry,
    input  wire [  `LG_WAITER_W-1:0] head_wr_waiter,
    input  wire [       CHUNK_W-1:0] head_wr_chunk,
    input  wire                      next_wr_valid,
    input  wire [  `LG_WAITER_W-1:0] next_wr_from,
    input  wire [  `LG_WAITER_W-1:0] next_wr_waiter,
    // Landing response
    input  wire                      ld_valid,
    input  wire [       ENTRY_W-1:0] ld_entry,
    input  wire [               1:0] ld_resp,
    input  wire [               9:0] ld_length,
    // Entry flops
    input  wire [   NUM_ENTRIES-1:0] walk_pending,
    input  wire [   NUM_ENTRIES-1:0] failed,
    input  wire [   NUM_ENTRIES-1:0] waiting,
    input  wire [NUM_ENTRIES*10-1:0] count,
    output wire                      walk_start_valid,
    output wire [       ENTRY_W-1:0] walk_start_entry,
    output wire                      walk_done_valid,
    output wire [       ENTRY_W-1:0] walk_done_entry,
    // To lg_assemble
    output wire                      wk_valid,
    input  wire                      wk_ready,
    output wire [  `LG_WAITER_W-1:0] wk_waiter,
    output wire [       ENTRY_W-1:0] wk_entry,
    output wire [       CHUNK_W-1:0] wk_chunk,
    output wire                      wk_error,
    output wire [               1:0] wk_resp
);

    localparam N = NUM_ENTRIES;

    reg                     active_reg;
    reg                     first_reg;
    reg  [     ENTRY_W-1:0] entry_reg;
    reg  [             9:0] remaining_reg;
    reg                     use_length_reg;

    wire [`LG_WAITER_W-1:0] head_rd;
    wire [`LG_WAITER_W-1:0] next_rd;
    wire [     CHUNK_W-1:0] chunk_rd;
    wire [             1:0] resp_rd;
    wire [             9:0] length_rd;

    // A landed entry's list is as long as its count at landing, because later
    // merges are not linked. An orphan walked without landing has no such
    // merges, so its count is used.
    wire [             9:0] remaining = (first_reg && use_length_reg) ? length_rd : remaining_reg;
    wire                    send = active_reg && wk_ready;
    wire                    last = (remaining == 10'd1);
    wire [`LG_WAITER_W-1:0] waiter = first_reg ? head_rd : next_rd;

    // Next landed entry, round robin. The pick is held in a register until
    // its walk starts, so wk_ready only moves the held picks. A pending entry
    // stays pending until its walk starts.
    wire                    next_valid;
    wire [     ENTRY_W-1:0] next_entry;
    wire                    start = next_valid && (!active_reg || (send && last));

    lg_track_pick #(
        .ROTATE     (1),
        .NUM_ENTRIES(NUM_ENTRIES),
        .ENTRY_W    (ENTRY_W)
    ) u_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (walk_pending),
        .take      (start),
        .drop_valid(1'b0),
        .drop_entry({ENTRY_W{1'b0}}),
        .pick_valid(next_valid),
        .pick_entry(next_entry)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg     <= 1'b0;
            first_reg      <= 1'b0;
            entry_reg      <= {ENTRY_W{1'b0}};
            remaining_reg  <= 10'd0;
            use_length_reg <= 1'b0;
        end else if (start) begin
            active_reg     <= 1'b1;
            first_reg      <= 1'b1;
            entry_reg      <= next_entry;
            remaining_reg  <= count[next_entry*10+:10];
            use_length_reg <= !waiting[next_entry];
        end else if (send) begin
            first_reg     <= 1'b0;
            remaining_reg <= remaining - 10'd1;
            if (last) begin
                active_reg <= 1'b0;
            end
        end
    end

    // List RAMs
    lg_ram_1r1w #(
        .WIDTH (`LG_WAITER_W),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
        .GROUPS(1)
    ) u_head_ram (
        .clk    (clk),
        .wr_en  (head_wr_valid),
        .wr_mask(1'b1),
        .wr_addr(head_wr_entry),
        .wr_data(head_wr_waiter),
        .rd_en  (start),
        .rd_addr(next_entry),
        .rd_data(head_rd)
    );

    lg_ram_1r1w #(
        .WIDTH (CHUNK_W),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
        .GROUPS(1)
    ) u_chunk_ram (
        .clk    (clk),
        .wr_en  (head_wr_valid),
        .wr_mask(1'b1),
        .wr_addr(head_wr_entry),
        .wr_data(head_wr_chunk),
        .rd_en  (start),
        .rd_addr(next_entry),
        .rd_data(chunk_rd)
    );

    lg_ram_1r1w #(
        .WIDTH (2),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
        .GROUPS(1)
    ) u_resp_ram (
        .clk    (clk),
        .wr_en  (ld_valid),
        .wr_mask(1'b1),
        .wr_addr(ld_entry),
        .wr_data(ld_resp),
        .rd_en  (start),
        .rd_addr(next_entry),
        .rd_data(resp_rd)
    );

    lg_ram_1r1w #(
        .WIDTH (10),
        .DEPTH (N),
        .ADDR_W(ENTRY_W),
        .GROUPS(1)
    ) u_length_ram (
        .clk    (clk),
        .wr_en  (ld_valid),
        .wr_mask(1'b1),
        .wr_addr(ld_entry),
        .wr_data(ld_length),
        .rd_en  (start),
        .rd_addr(next_entry),
        .rd_data(length_rd)
    );

    // The next waiter is read as the current one is sent
    lg_ram_1r1w #(
        .WIDTH (`LG_WAITER_W),
        .DEPTH (NUM_WAITERS),
        .ADDR_W(`LG_WAITER_W),
        .GROUPS(1)
    ) u_next_ram (
        .clk    (clk),
        .wr_en  (next_wr_valid),
        .wr_mask(1'b1),
        .wr_addr(next_wr_from),
        .wr_data(next_wr_waiter),
        .rd_en  (send && !last),
        .rd_addr(waiter),
        .rd_data(next_rd)
    );

    assign walk_start_valid = start;
    assign walk_start_entry = next_entry;
    assign walk_done_valid  = send && last;
    assign walk_done_entry  = entry_reg;

    // A WAIT_WRITE orphan never read its row, so its waiters go out as errors
    // with an OKAY response and are all dropped by their draining lanes.
    wire entry_failed = failed[entry_reg];
    wire entry_waiting = waiting[entry_reg];

    assign wk_valid  = active_reg;
    assign wk_waiter = waiter;
    assign wk_entry  = entry_reg;
    assign wk_chunk  = chunk_rd;
    assign wk_error  = entry_failed || entry_waiting;
    assign wk_resp   = entry_failed ? resp_rd : `LG_AXI_RESP_OKAY;

endmodule
