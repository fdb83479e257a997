`include "lg_defines.vh"

// Step factor of row-wise Adagrad, once a slot has its scaled sum of squares
// and its state word. A root stage adds the two for the new state and takes
// the root, and a divide stage adds eps and divides lr by the result. Each
// stage has its own adder and holds one slot, so the root of one slot runs
// beside the divide of another, and both run while lg_update_sum works on the
// next slot. A slot that is restarted or cancelled meanwhile still runs to the
// end, and the result is dropped.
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

    localparam SLOTS = `LG_NUM_USLOTS;

    localparam ROOT_STATE_W = 2;
    localparam [ROOT_STATE_W-1:0] RS_IDLE = 2'd0;
    localparam [ROOT_STATE_W-1:0] RS_STATE_ADD = 2'd1;
    localparam [ROOT_STATE_W-1:0] RS_ROOT = 2'd2;
    localparam [ROOT_STATE_W-1:0] RS_HAND = 2'd3;

    localparam DIV_STATE_W = 2;
    localparam [DIV_STATE_W-1:0] DS_IDLE = 2'd0;
    localparam [DIV_STATE_W-1:0] DS_EPS_ADD = 2'd1;
    localparam [DIV_STATE_W-1:0] DS_DIVIDE = 2'd2;
    localparam [DIV_STATE_W-1:0] DS_DONE = 2'd3;

    integer                    s;

    reg     [ROOT_STATE_W-1:0] root_state_reg;
    reg     [ `LG_USLOT_W-1:0] root_slot_reg;
    reg                        root_killed_reg;
    reg                        root_add_busy_reg;
    reg                        root_started_reg;
    reg     [            31:0] root_state_value_reg;
    reg     [            31:0] root_value_reg;

    reg     [ DIV_STATE_W-1:0] div_state_reg;
    reg     [ `LG_USLOT_W-1:0] div_slot_reg;
    reg                        div_killed_reg;
    reg                        div_add_busy_reg;
    reg                        div_started_reg;
    reg     [            31:0] div_state_value_reg;
    reg     [            31:0] div_value_reg;

    // Slots in either stage, which may still be asking
    reg     [       SLOTS-1:0] owned_reg;

    wire    [       SLOTS-1:0] pick_grant;
    wire    [ `LG_USLOT_W-1:0] pick_slot;
    wire                       pick_any;
    wire                       pick_take = (root_state_reg == RS_IDLE) && pick_any;
    wire                       hand = (root_state_reg == RS_HAND) && (div_state_reg == DS_IDLE);

    lg_rr_arb #(
        .N    (SLOTS),
        .IDX_W(`LG_USLOT_W)
    ) u_pick_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (step_request & ~owned_reg),
        .advance    (pick_take),
        .grant      (pick_grant),
        .grant_index(pick_slot),
        .grant_valid(pick_any)
    );

    wire [31:0] scaled = slot_scaled[root_slot_reg*32+:32];
    wire [31:0] state_in = slot_state[root_slot_reg*32+:32];
    wire [31:0] lr = slot_lr[div_slot_reg*32+:32];
    wire [31:0] eps = slot_eps[div_slot_reg*32+:32];

    // Root stage
    wire root_add_issue = (root_state_reg == RS_STATE_ADD) && !root_add_busy_reg;
    wire root_sum_valid;
    wire [31:0] root_sum;
    wire root_add_out = (root_state_reg == RS_STATE_ADD) && root_add_busy_reg && root_sum_valid;
    wire root_busy;
    wire root_done;
    wire [31:0] root_result;

    lg_fp_add_pipe u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (1'b1),
        .in_valid (root_add_issue),
        .in_a     (state_in),
        .in_b     (scaled),
        .out_valid(root_sum_valid),
        .out_sum  (root_sum)
    );

    lg_fp_sqrt u_root (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   ((root_state_reg == RS_ROOT) && !root_started_reg && !root_busy),
        .in_a    (root_state_value_reg),
        .busy    (root_busy),
        .done    (root_done),
        .out_root(root_result)
    );

    // Divide stage
    wire        div_add_issue = (div_state_reg == DS_EPS_ADD) && !div_add_busy_reg;
    wire        div_sum_valid;
    wire [31:0] div_sum;
    wire        div_add_out = (div_state_reg == DS_EPS_ADD) && div_add_busy_reg && div_sum_valid;
    wire        divide_busy;
    wire        divide_done;
    wire [31:0] divide_result;

    lg_fp_add_pipe u_eps_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (1'b1),
        .in_valid (div_add_issue),
        .in_a     (div_value_reg),
        .in_b     (eps),
        .out_valid(div_sum_valid),
        .out_sum  (div_sum)
    );

    lg_fp_div u_divide (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       ((div_state_reg == DS_DIVIDE) && !div_started_reg && !divide_busy),
        .in_a        (lr),
        .in_b        (div_value_reg),
        .busy        (divide_busy),
        .done        (divide_done),
        .out_quotient(divide_result)
    );

    // Root sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            root_state_reg    <= RS_IDLE;
            root_slot_reg     <= {`LG_USLOT_W{1'b0}};
            root_killed_reg   <= 1'b0;
            root_add_busy_reg <= 1'b0;
            root_started_reg  <= 1'b0;
        end else begin
            if (kill_mask[root_slot_reg] && (root_state_reg != RS_IDLE)) begin
                root_killed_reg <= 1'b1;
            end
            if (root_add_issue) begin
                root_add_busy_reg <= 1'b1;
            end else if (root_add_out) begin
                root_add_busy_reg <= 1'b0;
            end
            if ((root_state_reg == RS_ROOT) && root_done) begin
                root_started_reg <= 1'b0;
            end else if (root_state_reg == RS_ROOT) begin
                root_started_reg <= 1'b1;
            end

            case (root_state_reg)
                RS_IDLE: begin
                    if (pick_take) begin
                        root_slot_reg   <= pick_slot;
                        root_killed_reg <= kill_mask[pick_slot];
                        root_state_reg  <= RS_STATE_ADD;
                    end
                end
                RS_STATE_ADD: begin
                    if (root_add_out) begin
                        root_state_reg <= RS_ROOT;
                    end
                end
                RS_ROOT: begin
                    if (root_done) begin
                        root_state_reg <= RS_HAND;
                    end
                end
                default: begin
                    if (hand) begin
                        root_state_reg <= RS_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (root_add_out) begin
            root_state_value_reg <= root_sum;
        end
        if (root_done) begin
            root_value_reg <= root_result;
        end
    end

    // Divide sequence
    always @(posedge clk) begin
        if (!rst_n) begin
            div_state_reg    <= DS_IDLE;
            div_slot_reg     <= {`LG_USLOT_W{1'b0}};
            div_killed_reg   <= 1'b0;
            div_add_busy_reg <= 1'b0;
            div_started_reg  <= 1'b0;
        end else begin
            if (kill_mask[div_slot_reg] && (div_state_reg != DS_IDLE)) begin
                div_killed_reg <= 1'b1;
            end
            if (div_add_issue) begin
                div_add_busy_reg <= 1'b1;
            end else if (div_add_out) begin
                div_add_busy_reg <= 1'b0;
            end
            if ((div_state_reg == DS_DIVIDE) && divide_done) begin
                div_started_reg <= 1'b0;
            end else if (div_state_reg == DS_DIVIDE) begin
                div_started_reg <= 1'b1;
            end

            case (div_state_reg)
                DS_IDLE: begin
                    if (hand) begin
                        div_slot_reg   <= root_slot_reg;
                        div_killed_reg <= root_killed_reg || kill_mask[root_slot_reg];
                        div_state_reg  <= DS_EPS_ADD;
                    end
                end
                DS_EPS_ADD: begin
                    if (div_add_out) begin
                        div_state_reg <= DS_DIVIDE;
                    end
                end
                DS_DIVIDE: begin
                    if (divide_done) begin
                        div_state_reg <= DS_DONE;
                    end
                end
                default: begin
                    div_state_reg <= DS_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (hand) begin
            div_state_value_reg <= root_state_value_reg;
            div_value_reg       <= root_value_reg;
        end
        if (div_add_out) begin
            div_value_reg <= div_sum;
        end
        if (divide_done) begin
            div_value_reg <= divide_result;
        end
    end

    // Ownership, from the pick to the end of the divide
    always @(posedge clk) begin
        if (!rst_n) begin
            owned_reg <= {SLOTS{1'b0}};
        end else begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                if (pick_take && (pick_slot == s[`LG_USLOT_W-1:0])) begin
                    owned_reg[s] <= 1'b1;
                end else if ((div_state_reg == DS_DONE) && (div_slot_reg == s[`LG_USLOT_W-1:0])) begin
                    owned_reg[s] <= 1'b0;
                end
            end
        end
    end

    assign step_done_valid  = (div_state_reg == DS_DONE) && !div_killed_reg && !kill_mask[div_slot_reg];
    assign step_done_slot = div_slot_reg;
    assign step_done_state = div_state_value_reg;
    assign step_done_factor = div_value_reg;

    wire unused_grant = |pick_grant;

endmodule
