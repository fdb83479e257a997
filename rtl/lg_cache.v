`include "lg_defines.vh"

/* verilator lint_off UNUSEDSIGNAL */
// Inputs are unused until the unit is built

module lg_cache (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             cinv_valid,
    output wire                             cinv_ready,
    input  wire [          `LG_TABLE_W-1:0] cinv_table,
    input  wire [                      1:0] cinv_slot_mask,
    input  wire [            `LG_ROW_W-1:0] cinv_first,
    input  wire [           `LG_ROWS_W-1:0] cinv_count,
    output wire                             cinv_done,
    input  wire [`LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    input  wire                             rq_valid,
    output wire                             rq_ready,
    input  wire [          `LG_ENTRY_W-1:0] rq_entry,
    input  wire [            `LG_JOB_W-1:0] rq_job,
    input  wire [          `LG_TABLE_W-1:0] rq_table,
    input  wire                             rq_gen_slot,
    input  wire [            `LG_ROW_W-1:0] rq_row,
    input  wire [          `LG_CHUNK_W-1:0] rq_chunk,
    input  wire [          `LG_BEATS_W-1:0] rq_beats,
    input  wire                             rq_fill,
    output wire                             fq_valid,
    input  wire                             fq_ready,
    output wire [          `LG_ENTRY_W-1:0] fq_entry,
    output wire [            `LG_JOB_W-1:0] fq_job,
    output wire [            `LG_ROW_W-1:0] fq_row,
    output wire [          `LG_CHUNK_W-1:0] fq_chunk,
    output wire [          `LG_BEATS_W-1:0] fq_beats,
    input  wire [      `LG_NUM_ENTRIES-1:0] entry_orphan,
    input  wire [      `LG_NUM_ENTRIES-1:0] entry_nofill,
    input  wire                             l0_valid,
    input  wire [          `LG_ENTRY_W-1:0] l0_entry,
    input  wire [      `LG_LAND_ADDR_W-1:0] l0_addr,
    input  wire [           `LG_DATA_W-1:0] l0_data,
    input  wire [                      1:0] l0_resp,
    input  wire [          `LG_BEATS_W-1:0] l0_beats,
    input  wire                             l1_valid,
    input  wire [          `LG_ENTRY_W-1:0] l1_entry,
    input  wire [      `LG_LAND_ADDR_W-1:0] l1_addr,
    input  wire [           `LG_DATA_W-1:0] l1_data,
    input  wire [                      1:0] l1_resp,
    input  wire [          `LG_BEATS_W-1:0] l1_beats,
    output wire                             lc_valid,
    input  wire                             lc_ready,
    output wire [          `LG_ENTRY_W-1:0] lc_entry,
    output wire [      `LG_LAND_ADDR_W-1:0] lc_addr,
    output wire [           `LG_DATA_W-1:0] lc_data,
    output wire [                      1:0] lc_resp,
    output wire [          `LG_BEATS_W-1:0] lc_beats,
    input  wire                             ld_valid,
    input  wire [          `LG_ENTRY_W-1:0] ld_entry,
    input  wire                             ld_error,
    input  wire [                      1:0] ld_resp,
    input  wire                             uinv_valid,
    output wire                             uinv_ready,
    input  wire [          `LG_TABLE_W-1:0] uinv_table,
    input  wire                             uinv_slot,
    input  wire [            `LG_ROW_W-1:0] uinv_row
);

    // The row cache is not built yet. Every request goes to the fetch unit,
    // nothing hits or fills, and invalidations finish at once.
    assign fq_valid   = rq_valid;
    assign rq_ready   = fq_ready;
    assign fq_entry   = rq_entry;
    assign fq_job     = rq_job;
    assign fq_row     = rq_row;
    assign fq_chunk   = rq_chunk;
    assign fq_beats   = rq_beats;

    assign lc_valid   = 1'b0;
    assign lc_entry   = {`LG_ENTRY_W{1'b0}};
    assign lc_addr    = {`LG_LAND_ADDR_W{1'b0}};
    assign lc_data    = {`LG_DATA_W{1'b0}};
    assign lc_resp    = 2'b00;
    assign lc_beats   = {`LG_BEATS_W{1'b0}};

    assign cinv_ready = 1'b1;
    assign cinv_done  = cinv_valid;
    assign uinv_ready = 1'b1;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
