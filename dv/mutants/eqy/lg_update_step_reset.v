`include "lg_defines.vh"

// lg_update_step held in reset for its first cycle, for equivalence from reset
module lg_update_step_reset (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [   `LG_NUM_USLOTS-1:0] step_request,
    input  wire [`LG_NUM_USLOTS*32-1:0] slot_lr,
    input  wire [`LG_NUM_USLOTS*32-1:0] slot_eps,
    input  wire [`LG_NUM_USLOTS*32-1:0] slot_scaled,
    input  wire [`LG_NUM_USLOTS*32-1:0] slot_state,
    input  wire [   `LG_NUM_USLOTS-1:0] kill_mask,
    output wire                         step_done_valid,
    output wire [      `LG_USLOT_W-1:0] step_done_slot,
    output wire [                 31:0] step_done_state,
    output wire [                 31:0] step_done_factor
);

    // The only initial value in the proof. It forces a reset in the first
    // cycle, and the outputs are compared from the next cycle on.
    reg started = 1'b0;
    always @(posedge clk) started <= 1'b1;

    wire                   step_valid;
    wire [`LG_USLOT_W-1:0] step_slot;
    wire [           31:0] step_state;
    wire [           31:0] step_factor;

    lg_update_step u_step (
        .clk             (clk),
        .rst_n           (rst_n && started),
        .step_request    (step_request),
        .slot_lr         (slot_lr),
        .slot_eps        (slot_eps),
        .slot_scaled     (slot_scaled),
        .slot_state      (slot_state),
        .kill_mask       (kill_mask),
        .step_done_valid (step_valid),
        .step_done_slot  (step_slot),
        .step_done_state (step_state),
        .step_done_factor(step_factor)
    );

    assign step_done_valid  = started && step_valid;
    assign step_done_slot   = started ? step_slot : {`LG_USLOT_W{1'b0}};
    assign step_done_state  = started ? step_state : 32'd0;
    assign step_done_factor = started ? step_factor : 32'd0;

endmodule
