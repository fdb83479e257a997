`include "lg_defines.vh"

// lg_update_step held in reset for its first cycle, for equivalence from reset
module lg_update_step_reset (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [          `LG_NUM_USLOTS-1:0] sum_request,
    input  wire [          `LG_NUM_USLOTS-1:0] step_request,
    input  wire [`LG_NUM_USLOTS*`LG_DIM_W-1:0] slot_dim,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_lr,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_eps,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_scaled,
    input  wire [       `LG_NUM_USLOTS*32-1:0] slot_state,
    input  wire [          `LG_NUM_USLOTS-1:0] kill_mask,
    output wire                                rd_valid,
    output wire [                         1:0] rd_bank,
    output wire [                         6:0] rd_addr,
    input  wire                                rd_grant,
    input  wire [            4*`LG_DATA_W-1:0] rd_data,
    output wire                                sum_done_valid,
    output wire [             `LG_USLOT_W-1:0] sum_done_slot,
    output wire [                        31:0] sum_done_scaled,
    output wire                                step_done_valid,
    output wire [             `LG_USLOT_W-1:0] step_done_slot,
    output wire [                        31:0] step_done_state,
    output wire [                        31:0] step_done_factor
);

    // The only initial value in the proof. It forces a reset in the first
    // cycle, and the outputs are compared from the next cycle on.
    reg started = 1'b0;
    always @(posedge clk) started <= 1'b1;

    wire                   step_rd_valid;
    wire [            1:0] step_rd_bank;
    wire [            6:0] step_rd_addr;
    wire                   step_sum_valid;
    wire [`LG_USLOT_W-1:0] step_sum_slot;
    wire [           31:0] step_sum_scaled;
    wire                   step_step_valid;
    wire [`LG_USLOT_W-1:0] step_step_slot;
    wire [           31:0] step_step_state;
    wire [           31:0] step_step_factor;

    lg_update_step u_step (
        .clk             (clk),
        .rst_n           (rst_n && started),
        .sum_request     (sum_request),
        .step_request    (step_request),
        .slot_dim        (slot_dim),
        .slot_lr         (slot_lr),
        .slot_eps        (slot_eps),
        .slot_scaled     (slot_scaled),
        .slot_state      (slot_state),
        .kill_mask       (kill_mask),
        .rd_valid        (step_rd_valid),
        .rd_bank         (step_rd_bank),
        .rd_addr         (step_rd_addr),
        .rd_grant        (rd_grant),
        .rd_data         (rd_data),
        .sum_done_valid  (step_sum_valid),
        .sum_done_slot   (step_sum_slot),
        .sum_done_scaled (step_sum_scaled),
        .step_done_valid (step_step_valid),
        .step_done_slot  (step_step_slot),
        .step_done_state (step_step_state),
        .step_done_factor(step_step_factor)
    );

    assign rd_valid         = started && step_rd_valid;
    assign rd_bank          = started ? step_rd_bank : 2'd0;
    assign rd_addr          = started ? step_rd_addr : 7'd0;
    assign sum_done_valid   = started && step_sum_valid;
    assign sum_done_slot    = started ? step_sum_slot : {`LG_USLOT_W{1'b0}};
    assign sum_done_scaled  = started ? step_sum_scaled : 32'd0;
    assign step_done_valid  = started && step_step_valid;
    assign step_done_slot   = started ? step_step_slot : {`LG_USLOT_W{1'b0}};
    assign step_done_state  = started ? step_step_state : 32'd0;
    assign step_done_factor = started ? step_step_factor : 32'd0;

endmodule
