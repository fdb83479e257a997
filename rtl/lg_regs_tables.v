`include "lg_defines.vh"

// Table descriptor store with two slots per table. The descriptors sit in a
// one-read one-write RAM, while the live bits, defined bits, reference counts
// and generations are flops, so admission can read the live slot and raise
// its count in one cycle. Every per-slot vector is indexed by table * 2 + slot.
module lg_regs_tables (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     adm_valid,
    input  wire [                  `LG_TABLE_W-1:0] adm_table,
    output wire                                     adm_slot,
    output wire                                     adm_defined,
    output wire [                     `LG_TD_W-1:0] adm_desc,
    input  wire                                     rel_valid,
    input  wire [                  `LG_TABLE_W-1:0] rel_table,
    input  wire                                     rel_slot,
    input  wire                                     wr_valid,
    input  wire [                  `LG_TABLE_W-1:0] wr_table,
    input  wire                                     wr_slot,
    input  wire [                     `LG_TD_W-1:0] wr_desc,
    input  wire                                     flip_valid,
    input  wire [                  `LG_TABLE_W-1:0] flip_table,
    output wire [               `LG_NUM_TABLES-1:0] tbl_live,
    output wire [             2*`LG_NUM_TABLES-1:0] tbl_defined,
    output wire [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    output wire [   2*`LG_NUM_TABLES*`LG_GEN_W-1:0] tbl_gens
);

    localparam SLOTS = 2 * `LG_NUM_TABLES;

    reg  [`LG_NUM_TABLES-1:0] live_reg;
    reg  [         SLOTS-1:0] defined_reg;

    wire                      adm_live = live_reg[adm_table];
    wire [     `LG_TABLE_W:0] adm_index = {adm_table, adm_live};
    wire [     `LG_TABLE_W:0] rel_index = {rel_table, rel_slot};
    wire [     `LG_TABLE_W:0] wr_index = {wr_table, wr_slot};
    wire                      adm_take = adm_valid && defined_reg[adm_index];

    assign adm_slot    = adm_live;
    assign adm_defined = defined_reg[adm_index];
    assign tbl_live    = live_reg;
    assign tbl_defined = defined_reg;

    // Descriptor RAM
    lg_ram_1r1w #(
        .WIDTH (`LG_TD_W),
        .DEPTH (SLOTS),
        .ADDR_W(`LG_TABLE_W + 1),
        .GROUPS(1)
    ) u_desc_ram (
        .clk    (clk),
        .wr_en  (wr_valid),
        .wr_mask(1'b1),
        .wr_addr(wr_index),
        .wr_data(wr_desc),
        .rd_en  (adm_valid),
        .rd_addr(adm_index),
        .rd_data(adm_desc)
    );

    // Live and defined bits
    always @(posedge clk) begin
        if (!rst_n) begin
            live_reg    <= {`LG_NUM_TABLES{1'b0}};
            defined_reg <= {SLOTS{1'b0}};
        end else begin
            if (flip_valid) begin
                live_reg[flip_table] <= !live_reg[flip_table];
            end
            if (wr_valid) begin
                defined_reg[wr_index] <= 1'b1;
            end
        end
    end

    // Reference counts and generations per slot
    genvar s;
    generate
        for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
            reg  [`LG_REFCNT_W-1:0] count_reg;
            reg  [   `LG_GEN_W-1:0] gen_reg;

            wire                    count_up = adm_take && (adm_index == s);
            wire                    count_down = rel_valid && (rel_index == s);

            always @(posedge clk) begin
                if (!rst_n) begin
                    count_reg <= {`LG_REFCNT_W{1'b0}};
                    gen_reg   <= {`LG_GEN_W{1'b0}};
                end else begin
                    if (count_up && !count_down) begin
                        count_reg <= count_reg + 1'b1;
                    end else if (count_down && !count_up) begin
                        count_reg <= count_reg - 1'b1;
                    end
                    if (wr_valid && (wr_index == s)) begin
                        gen_reg <= wr_desc[`LG_TD_GEN+:`LG_GEN_W];
                    end
                end
            end

            assign tbl_refcnt[s*`LG_REFCNT_W+:`LG_REFCNT_W] = count_reg;
            assign tbl_gens[s*`LG_GEN_W+:`LG_GEN_W]         = gen_reg;
        end
    endgenerate

endmodule
