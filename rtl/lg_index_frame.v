`include "lg_defines.vh"

// Bag framing of lg_index. In the first cycle we pick the lowest free lane and
// the oldest staged bag that may be framed, and in the second we read the
// job's fields and load the lane, unless the bag's queue was aborted or
// paused in between. The frame message names the lane's new waiter bank.
module lg_index_frame #(
    parameter NUM_JOBS  = `LG_NUM_JOBS,
    parameter JOB_W     = `LG_JOB_W,
    parameter NUM_LANES = `LG_NUM_LANES,
    parameter LANE_W    = `LG_LANE_W,
    parameter ENTRY_W   = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort_valid,
    input  wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [`LG_NUM_QUEUES-1:0] q_frame_en,
    input  wire                      jctx_valid,
    input  wire [         JOB_W-1:0] jctx_job,
    input  wire [               5:0] jctx_base_low,
    input  wire [               5:0] jctx_stride_low,
    input  wire [     `LG_DIM_W-1:0] jctx_dim,
    input  wire [     `LG_FMT_W-1:0] jctx_fmt,
    input  wire                      jctx_idx64,
    input  wire [               1:0] jctx_pool,
    input  wire [   `LG_TABLE_W-1:0] jctx_table,
    input  wire                      jctx_gen_slot,
    input  wire [              63:0] jctx_pad,
    input  wire [    `LG_ROWS_W-1:0] jctx_rows,
    input  wire [               1:0] jctx_oob,
    input  wire [      NUM_JOBS-1:0] job_valid,
    input  wire [     NUM_LANES-1:0] free_lanes,
    input  wire [     NUM_LANES-1:0] lane_bank,
    input  wire                      frame_avail,
    input  wire [       ENTRY_W-1:0] frame_entry,
    input  wire [         JOB_W-1:0] frame_job,
    input  wire                      sel_dead,
    input  wire [     `LG_BAG_W-1:0] sel_bag,
    output wire                      frame_go,
    output wire [        LANE_W-1:0] frame_lane,
    output wire [       ENTRY_W-1:0] frame_sel,
    output wire [         JOB_W-1:0] frame_job_sel,
    output wire [   `LG_QUEUE_W-1:0] frame_queue,
    output wire [   `LG_TABLE_W-1:0] frame_table,
    output wire                      frame_gen_slot,
    output wire [              63:0] frame_pad,
    output wire [    `LG_ROWS_W-1:0] frame_rows,
    output wire [               1:0] frame_oob,
    output wire                      frame_wsum,
    output wire                      frame_idx64,
    output wire [               5:0] frame_base_low,
    output wire [               5:0] frame_stride_low,
    output wire [              12:0] frame_row_bytes,
    output wire                      frm_valid,
    output wire [        LANE_W-1:0] frm_lane,
    output wire [         JOB_W-1:0] frm_job,
    output wire [     `LG_BAG_W-1:0] frm_bag,
    output wire                      frm_bank
);

    localparam LANES = NUM_LANES;

    integer               l;

    // Framing, first cycle: choose a free lane and the oldest staged bag
    reg                   f1_valid_reg;
    reg     [ LANE_W-1:0] f1_lane_reg;
    reg     [ENTRY_W-1:0] f1_entry_reg;
    reg     [  JOB_W-1:0] f1_job_reg;

    reg                   free_lane_any;
    reg     [ LANE_W-1:0] free_lane;
    always @(*) begin
        free_lane_any = 1'b0;
        free_lane     = {LANE_W{1'b0}};
        for (l = LANES - 1; l >= 0; l = l - 1) begin
            if (free_lanes[l]) begin
                free_lane_any = 1'b1;
                free_lane     = l[LANE_W-1:0];
            end
        end
    end

    wire f0_pick = !f1_valid_reg && free_lane_any && frame_avail;

    always @(posedge clk) begin
        if (!rst_n) begin
            f1_valid_reg <= 1'b0;
        end else begin
            f1_valid_reg <= f0_pick;
        end
    end

    always @(posedge clk) begin
        if (f0_pick) begin
            f1_lane_reg  <= free_lane;
            f1_entry_reg <= frame_entry;
            f1_job_reg   <= frame_job;
        end
    end

    // Framing, second cycle: load the lane unless the bag was aborted or paused
    wire [`LG_QUEUE_W-1:0] f1_queue = f1_job_reg[JOB_W-1:1];
    wire f1_cancel = sel_dead || (abort_valid && abort_mask[f1_queue]) || !q_frame_en[f1_queue];

    assign frame_go = f1_valid_reg && !f1_cancel;

    // Bag fields of the job, read only for a bag that is framed
    localparam FRAME_W = 6 + `LG_DIM_W + `LG_FMT_W + 1 + 2 + `LG_TABLE_W + 1 + 64 + `LG_ROWS_W + 2 + 6;

    wire [FRAME_W-1:0] f1_fields;

    lg_job_ctx #(
        .WIDTH   (FRAME_W),
        .READS   (1),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_frame_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .job_valid(job_valid),
        .wr_valid(jctx_valid),
        .wr_job(jctx_job),
        .wr_data({
            jctx_base_low,
            jctx_dim,
            jctx_fmt,
            jctx_idx64,
            jctx_pool,
            jctx_table,
            jctx_gen_slot,
            jctx_pad,
            jctx_rows,
            jctx_oob,
            jctx_stride_low
        }),
        .rd_valid(rst_n && frame_go),
        .rd_job(f1_job_reg),
        .rd_data(f1_fields)
    );

    wire [            5:0] f1_base_low;
    wire [  `LG_DIM_W-1:0] f1_dim;
    wire [  `LG_FMT_W-1:0] f1_fmt;
    wire                   f1_idx64;
    wire [            1:0] f1_pool;
    wire [`LG_TABLE_W-1:0] f1_table;
    wire                   f1_gen_slot;
    wire [           63:0] f1_pad;
    wire [ `LG_ROWS_W-1:0] f1_rows;
    wire [            1:0] f1_oob;
    wire [            5:0] f1_stride_low;

    assign {f1_base_low, f1_dim, f1_fmt, f1_idx64, f1_pool, f1_table, f1_gen_slot, f1_pad, f1_rows, f1_oob,
            f1_stride_low} = f1_fields;

    wire        f1_wsum = (f1_pool == `LG_POOL_WSUM);
    reg  [12:0] f1_row_bytes;
    always @(*) begin
        case (f1_fmt)
            `LG_FMT_BF16, `LG_FMT_FP16: f1_row_bytes = {1'b0, f1_dim, 1'b0};
            `LG_FMT_FP8:                f1_row_bytes = {2'd0, f1_dim};
            `LG_FMT_INT8:               f1_row_bytes = {2'd0, f1_dim} + 13'd8;
            `LG_FMT_INT4:               f1_row_bytes = {3'd0, f1_dim[`LG_DIM_W-1:1]} + 13'd8;
            default:                    f1_row_bytes = {f1_dim, 2'd0};
        endcase
    end

    // Framing message
    reg                 frm_valid_reg;
    reg [   LANE_W-1:0] frm_lane_reg;
    reg [    JOB_W-1:0] frm_job_reg;
    reg [`LG_BAG_W-1:0] frm_bag_reg;
    reg                 frm_bank_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            frm_valid_reg <= 1'b0;
        end else begin
            frm_valid_reg <= frame_go;
        end
    end

    always @(posedge clk) begin
        if (frame_go) begin
            frm_lane_reg <= f1_lane_reg;
            frm_job_reg  <= f1_job_reg;
            frm_bag_reg  <= sel_bag;
            frm_bank_reg <= !lane_bank[f1_lane_reg];
        end
    end

    assign frm_valid        = frm_valid_reg;
    assign frm_lane         = frm_lane_reg;
    assign frm_job          = frm_job_reg;
    assign frm_bag          = frm_bag_reg;
    assign frm_bank         = frm_bank_reg;

    assign frame_lane       = f1_lane_reg;
    assign frame_sel        = f1_entry_reg;
    assign frame_job_sel    = f1_job_reg;
    assign frame_queue      = f1_queue;
    assign frame_table      = f1_table;
    assign frame_gen_slot   = f1_gen_slot;
    assign frame_pad        = f1_pad;
    assign frame_rows       = f1_rows;
    assign frame_oob        = f1_oob;
    assign frame_wsum       = f1_wsum;
    assign frame_idx64      = f1_idx64;
    assign frame_base_low   = f1_base_low;
    assign frame_stride_low = f1_stride_low;
    assign frame_row_bytes  = f1_row_bytes;

endmodule
