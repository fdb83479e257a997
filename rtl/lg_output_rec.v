`include "lg_defines.vh"

// Forms 16-byte error records for lanes that ended in error, for results
// whose write failed and for indices of UPDATE jobs, one record at a time.
// Records of aborting queues are taken first.
module lg_output_rec #(
    parameter JOB_W = `LG_JOB_W
) (
    input  wire                  clk,
    input  wire                  rst_n,
    output wire                  ctx_valid,
    output wire [     JOB_W-1:0] ctx_job,
    input  wire [`LG_ADDR_W-1:0] ctx_err_base,
    input  wire [          31:0] ctx_tag,
    input  wire                  slot_valid,
    output wire                  slot_ready,
    input  wire [     JOB_W-1:0] slot_job,
    input  wire [ `LG_BAG_W-1:0] slot_bag,
    input  wire [  `LG_EC_W-1:0] slot_cause,
    input  wire [           1:0] slot_resp,
    input  wire [ `LG_POS_W-1:0] slot_pos,
    input  wire                  slot_abort,
    input  wire                  werr_valid,
    output wire                  werr_ready,
    input  wire [     JOB_W-1:0] werr_job,
    input  wire [ `LG_BAG_W-1:0] werr_bag,
    input  wire [           1:0] werr_resp,
    input  wire                  werr_abort,
    input  wire                  ue_valid,
    output wire                  ue_ready,
    input  wire [     JOB_W-1:0] ue_job,
    input  wire [ `LG_POS_W-1:0] ue_pos,
    input  wire [  `LG_EC_W-1:0] ue_cause,
    input  wire [           1:0] ue_resp,
    input  wire                  ue_abort,
    output wire                  rec_busy,
    output wire                  rec_valid,
    input  wire                  rec_ready,
    output wire [     JOB_W-1:0] rec_job,
    output wire [`LG_ADDR_W-1:0] rec_addr,
    output wire [  `LG_ER_W-1:0] rec_data,
    output wire                  rec_update
);

    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_LOOK = 2'd1;
    localparam [STATE_W-1:0] ST_ADD = 2'd2;
    localparam [STATE_W-1:0] ST_HOLD = 2'd3;

    reg [STATE_W-1:0] state_reg;
    reg [JOB_W-1:0] job_reg;
    reg [`LG_BAG_W-1:0] bag_reg;
    reg [`LG_EC_W-1:0] cause_reg;
    reg [1:0] resp_reg;
    reg [`LG_POS_W-1:0] pos_reg;
    reg [`LG_ADDR_W-1:0] base_reg;
    reg [31:0] tag_reg;
    reg [`LG_ADDR_W-1:0] addr_reg;
    reg update_reg;

    // Aborting queues first. Within each class failed writes go first,
    // because they hold up the B channel.
    wire any_abort = (werr_valid && werr_abort) || (slot_valid && slot_abort) ||
                     (ue_valid && ue_abort);
    wire werr_open = werr_valid && (werr_abort || !any_abort);
    wire slot_open = slot_valid && (slot_abort || !any_abort);
    wire ue_open = ue_valid && (ue_abort || !any_abort);
    wire take_werr = (state_reg == ST_IDLE) && werr_open;
    wire take_slot = (state_reg == ST_IDLE) && !werr_open && slot_open;
    wire take_ue = (state_reg == ST_IDLE) && !werr_open && !slot_open && ue_open;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (take_werr || take_slot || take_ue) begin
                        state_reg <= ST_LOOK;
                    end
                end
                ST_LOOK: state_reg <= ST_ADD;
                ST_ADD:  state_reg <= ST_HOLD;
                default: begin
                    if (rec_ready) begin
                        state_reg <= ST_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (take_werr) begin
            job_reg   <= werr_job;
            bag_reg   <= werr_bag;
            cause_reg <= `LG_EC_WRITE;
            resp_reg  <= werr_resp;
            pos_reg   <= {`LG_POS_W{1'b0}};
        end else if (take_slot) begin
            job_reg   <= slot_job;
            bag_reg   <= slot_bag;
            cause_reg <= slot_cause;
            resp_reg  <= slot_resp;
            pos_reg   <= slot_pos;
        end else if (take_ue) begin
            job_reg   <= ue_job;
            bag_reg   <= ue_pos;
            cause_reg <= ue_cause;
            resp_reg  <= ue_resp;
            pos_reg   <= {`LG_POS_W{1'b0}};
        end
        if (take_werr || take_slot || take_ue) begin
            update_reg <= take_ue;
        end
        if (state_reg == ST_LOOK) begin
            base_reg <= ctx_err_base;
            tag_reg  <= ctx_tag;
        end
        if (state_reg == ST_ADD) begin
            addr_reg <= base_reg + {{(`LG_ADDR_W - `LG_BAG_W - 4) {1'b0}}, bag_reg, 4'b0000};
        end
    end

    assign ctx_valid = (state_reg == ST_LOOK);
    assign ctx_job = job_reg;
    assign slot_ready = take_slot;
    assign werr_ready = take_werr;
    assign ue_ready = take_ue;
    assign rec_update = update_reg;
    assign rec_busy = (state_reg != ST_IDLE);
    assign rec_valid = (state_reg == ST_HOLD);
    assign rec_job = job_reg;
    assign rec_addr = addr_reg;
    assign rec_data = {
        pos_reg,
        8'd0,
        4'd0,
        job_reg[JOB_W-1:1],
        6'd0,
        resp_reg,
        {(8 - `LG_EC_W) {1'b0}},
        cause_reg,
        bag_reg,
        tag_reg
    };

endmodule
