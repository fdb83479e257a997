`include "lg_defines.vh"

// Step factor of row-wise Adagrad, one slot at a time, once the slot has its
// scaled sum of squares and its state word. It adds the two for the new
// state, takes the root, adds eps and divides lr by the result. It has its
// own adder, so it runs while lg_update_sum works on the next slot. A slot
// that is restarted or cancelled meanwhile still runs to the end, and the
// result is dropped.
module lg_update_step (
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

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] ST_IDLE = 3'd0;
    localparam [STATE_W-1:0] ST_STATE_ADD = 3'd1;
    localparam [STATE_W-1:0] ST_ROOT = 3'd2;
    localparam [STATE_W-1:0] ST_EPS_ADD = 3'd3;
    localparam [STATE_W-1:0] ST_DIVIDE = 3'd4;
    localparam [STATE_W-1:0] ST_DONE = 3'd5;

    reg  [       STATE_W-1:0] state_reg;
    reg  [   `LG_USLOT_W-1:0] slot_reg;
    reg                       killed_reg;
    reg                       add_busy_reg;
    reg                       unit_started_reg;
    reg  [              31:0] value_reg;
    reg  [              31:0] state_value_reg;

    wire [`LG_NUM_USLOTS-1:0] pick_grant;
    wire [   `LG_USLOT_W-1:0] pick_slot;
    wire                      pick_any;
    wire                      pick_take = (state_reg == ST_IDLE) && pick_any;

    lg_rr_arb #(
        .N    (`LG_NUM_USLOTS),
        .IDX_W(`LG_USLOT_W)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (step_request),
        .advance    (pick_take),
        .grant      (pick_grant),
        .grant_index(pick_slot),
        .grant_valid(pick_any)
    );

    wire [31:0] lr = slot_lr[slot_reg*32+:32];
    wire [31:0] eps = slot_eps[slot_reg*32+:32];
    wire [31:0] scaled = slot_scaled[slot_reg*32+:32];
    wire [31:0] state_in = slot_state[slot_reg*32+:32];

    // Arithmetic
    wire        adding = (state_reg == ST_STATE_ADD) || (state_reg == ST_EPS_ADD);
    wire        add_issue = adding && !add_busy_reg;
    wire        sum_valid;
    wire [31:0] sum;
    wire        add_out = adding && add_busy_reg && sum_valid;
    wire        root_busy;
    wire        root_done;
    wire [31:0] root_value;
    wire        divide_busy;
    wire        divide_done;
    wire [31:0] divide_value;

    lg_fp_add_pipe u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (1'b1),
        .in_valid (add_issue),
        .in_a     ((state_reg == ST_STATE_ADD) ? state_in : value_reg),
        .in_b     ((state_reg == ST_STATE_ADD) ? scaled : eps),
        .out_valid(sum_valid),
        .out_sum  (sum)
    );

    lg_fp_sqrt u_root (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (state_reg == ST_ROOT && !unit_started_reg && !root_busy),
        .in_a    (value_reg),
        .busy    (root_busy),
        .done    (root_done),
        .out_root(root_value)
    );

    lg_fp_div u_divide (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (state_reg == ST_DIVIDE && !unit_started_reg && !divide_busy),
        .in_a        (lr),
        .in_b        (value_reg),
        .busy        (divide_busy),
        .done        (divide_done),
        .out_quotient(divide_value)
    );

    // Sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            slot_reg         <= {`LG_USLOT_W{1'b0}};
            killed_reg       <= 1'b0;
            add_busy_reg     <= 1'b0;
            unit_started_reg <= 1'b0;
        end else begin
            // The root and the divide start once on entry to their state
            if ((state_reg == ST_ROOT && root_done) || (state_reg == ST_DIVIDE && divide_done)) begin
                unit_started_reg <= 1'b0;
            end else if (state_reg == ST_ROOT || state_reg == ST_DIVIDE) begin
                unit_started_reg <= 1'b1;
            end
            if (kill_mask[slot_reg] && (state_reg != ST_IDLE)) begin
                killed_reg <= 1'b1;
            end
            if (add_issue) begin
                add_busy_reg <= 1'b1;
            end else if (add_out) begin
                add_busy_reg <= 1'b0;
            end

            case (state_reg)
                ST_IDLE: begin
                    killed_reg <= 1'b0;
                    if (pick_take) begin
                        slot_reg  <= pick_slot;
                        state_reg <= ST_STATE_ADD;
                    end
                end
                ST_STATE_ADD: begin
                    if (add_out) begin
                        state_reg <= ST_ROOT;
                    end
                end
                ST_ROOT: begin
                    if (root_done) begin
                        state_reg <= ST_EPS_ADD;
                    end
                end
                ST_EPS_ADD: begin
                    if (add_out) begin
                        state_reg <= ST_DIVIDE;
                    end
                end
                ST_DIVIDE: begin
                    if (divide_done) begin
                        state_reg <= ST_DONE;
                    end
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Data registers
    always @(posedge clk) begin
        if (add_out && state_reg == ST_STATE_ADD) begin
            value_reg       <= sum;
            state_value_reg <= sum;
        end
        if (root_done) begin
            value_reg <= root_value;
        end
        if (add_out && state_reg == ST_EPS_ADD) begin
            value_reg <= sum;
        end
        if (divide_done) begin
            value_reg <= divide_value;
        end
    end

    wire finished = (state_reg == ST_DONE) && !killed_reg && !(kill_mask[slot_reg]);

    assign step_done_valid  = finished;
    assign step_done_slot   = slot_reg;
    assign step_done_state  = state_value_reg;
    assign step_done_factor = value_reg;

    wire unused_grant = |pick_grant;

endmodule
