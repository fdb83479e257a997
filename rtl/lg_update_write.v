`include "lg_defines.vh"

// Write-out of the update unit, one slot at a time. The row's beats from
// lg_update_data leave as one or two uw_* bursts split at the 4 KB boundary,
// followed for row-wise Adagrad by the state word as a one-beat burst. A FIFO
// of the bursts in flight maps each write response back to its slot.
module lg_update_write (
    input  wire                   clk,
    input  wire                   rst_n,
    // Write request of a slot
    input  wire                   req_valid,
    output wire                   req_ready,
    input  wire [`LG_USLOT_W-1:0] req_slot,
    input  wire [ `LG_ADDR_W-1:0] req_addr,
    input  wire [`LG_BEATS_W-1:0] req_beats,
    input  wire                   req_state,
    input  wire [ `LG_ADDR_W-1:0] req_state_addr,
    input  wire [           31:0] req_state_value,
    // To lg_update_data
    output wire                   sd_write_valid,
    input  wire                   sd_write_ready,
    output wire [`LG_USLOT_W-1:0] sd_write_slot,
    input  wire                   dw_valid,
    output wire                   dw_ready,
    input  wire [ `LG_DATA_W-1:0] dw_data,
    input  wire [ `LG_STRB_W-1:0] dw_strb,
    /* verilator lint_off UNUSEDSIGNAL */
    // The beat count ends the row, dw_last is checked by assertion
    input  wire                   dw_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // To lg_output
    output wire                   uw_valid,
    input  wire                   uw_ready,
    output wire [ `LG_ADDR_W-1:0] uw_addr,
    output wire [`LG_BEATS_W-1:0] uw_beats,
    output wire [ `LG_DATA_W-1:0] uw_data,
    output wire [ `LG_STRB_W-1:0] uw_strb,
    output wire                   uw_last,
    input  wire                   uw_done_valid,
    input  wire [            1:0] uw_done_resp,
    // Bursts handed on and their responses
    output wire                   sent_valid,
    output wire [`LG_USLOT_W-1:0] sent_slot,
    output wire                   sent_final,
    output wire                   bdone_valid,
    output wire [`LG_USLOT_W-1:0] bdone_slot,
    output wire [            1:0] bdone_resp
);

    localparam [2:0] WR_IDLE = 3'd0;
    localparam [2:0] WR_SETUP = 3'd1;
    localparam [2:0] WR_START = 3'd2;
    localparam [2:0] WR_ROW = 3'd3;
    localparam [2:0] WR_STATE = 3'd4;

    localparam BEAT_W = `LG_ADDR_W + `LG_BEATS_W + `LG_DATA_W + `LG_STRB_W + 1;

    reg  [            2:0] state_reg;
    reg  [`LG_USLOT_W-1:0] slot_reg;
    reg  [ `LG_ADDR_W-1:0] addr_reg;
    reg  [ `LG_ADDR_W-1:0] page_reg;
    reg  [`LG_BEATS_W-1:0] beats_reg;
    reg  [`LG_BEATS_W-1:0] first_reg;
    reg  [`LG_BEATS_W-1:0] beat_reg;
    reg                    with_state_reg;
    reg  [ `LG_ADDR_W-1:0] state_addr_reg;
    reg  [           31:0] state_value_reg;

    wire                   skid_ready;
    wire                   take = (state_reg == WR_IDLE) && req_valid;

    assign req_ready      = take;
    assign sd_write_valid = (state_reg == WR_START);
    assign sd_write_slot  = slot_reg;

    // First burst up to the page end
    wire [`LG_BEATS_W-1:0] page_room = 7'd64 - {1'b0, addr_reg[11:6]};

    // Row beats and the state beat into the skid
    wire                   in_second = (beat_reg >= first_reg);
    wire                   row_push = (state_reg == WR_ROW) && dw_valid && skid_ready;
    wire                   row_final = (beat_reg == beats_reg - 1'b1);
    wire                   row_burst_end = row_final || (beat_reg == first_reg - 1'b1);
    wire                   state_push = (state_reg == WR_STATE) && skid_ready;
    wire [            3:0] state_lane = state_addr_reg[5:2];

    reg                    skid_valid;
    reg  [     BEAT_W-1:0] skid_in;

    always @(*) begin
        skid_valid = row_push || state_push;
        if (state_reg == WR_STATE) begin
            skid_in = {
                state_addr_reg[`LG_ADDR_W-1:6],
                6'd0,
                7'd1,
                {(`LG_DATA_W / 32) {state_value_reg}},
                {{(`LG_STRB_W - 4) {1'b0}}, 4'hF} << (state_lane * 4),
                1'b1
            };
        end else begin
            skid_in = {
                in_second ? page_reg : {addr_reg[`LG_ADDR_W-1:6], 6'd0},
                in_second ? (beats_reg - first_reg) : first_reg,
                dw_data,
                dw_strb,
                row_burst_end
            };
        end
    end

    assign dw_ready = (state_reg == WR_ROW) && skid_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= WR_IDLE;
        end else begin
            case (state_reg)
                WR_IDLE: begin
                    if (take) begin
                        state_reg <= WR_SETUP;
                    end
                end
                WR_SETUP: state_reg <= WR_START;
                WR_START: begin
                    if (sd_write_ready) begin
                        state_reg <= WR_ROW;
                    end
                end
                WR_ROW: begin
                    if (row_push && row_final) begin
                        state_reg <= with_state_reg ? WR_STATE : WR_IDLE;
                    end
                end
                default: begin
                    if (state_push) begin
                        state_reg <= WR_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (take) begin
            slot_reg        <= req_slot;
            addr_reg        <= req_addr;
            beats_reg       <= req_beats;
            with_state_reg  <= req_state;
            state_addr_reg  <= req_state_addr;
            state_value_reg <= req_state_value;
        end
        if (state_reg == WR_SETUP) begin
            page_reg  <= {addr_reg[`LG_ADDR_W-1:12] + 1'b1, 12'd0};
            first_reg <= (beats_reg < page_room) ? beats_reg : page_room;
            beat_reg  <= {`LG_BEATS_W{1'b0}};
        end
        if (row_push) begin
            beat_reg <= beat_reg + 1'b1;
        end
    end

    // Sent bursts
    reg sent_valid_reg;
    reg sent_final_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sent_valid_reg <= 1'b0;
        end else begin
            sent_valid_reg <= (row_push && row_burst_end) || state_push;
        end
    end

    always @(posedge clk) begin
        sent_final_reg <= state_push || (row_push && row_final && !with_state_reg);
    end

    assign sent_valid = sent_valid_reg;
    assign sent_slot  = slot_reg;
    assign sent_final = sent_final_reg;

    // Beat skid toward lg_output
    wire [BEAT_W-1:0] skid_out;
    wire              skid_burst_end;

    lg_skid #(
        .WIDTH(BEAT_W)
    ) u_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(skid_valid),
        .s_ready(skid_ready),
        .s_data (skid_in),
        .m_valid(uw_valid),
        .m_ready(uw_ready),
        .m_data (skid_out)
    );

    assign {uw_addr, uw_beats, uw_data, uw_strb, skid_burst_end} = skid_out;
    assign uw_last                                               = skid_burst_end;

    // Responses in burst order
    wire                   burst_push = (row_push && row_burst_end) || state_push;
    wire                   burst_ready;
    wire                   burst_valid;
    wire [`LG_USLOT_W-1:0] burst_slot;
    wire [            5:0] burst_count;

    lg_fifo #(
        .WIDTH (`LG_USLOT_W),
        .DEPTH (32),
        .ADDR_W(5)
    ) u_bursts (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(burst_push),
        .s_ready(burst_ready),
        .s_data (slot_reg),
        .m_valid(burst_valid),
        .m_ready(uw_done_valid),
        .m_data (burst_slot),
        .count  (burst_count)
    );

    reg                   bdone_valid_reg;
    reg [`LG_USLOT_W-1:0] bdone_slot_reg;
    reg [            1:0] bdone_resp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            bdone_valid_reg <= 1'b0;
        end else begin
            bdone_valid_reg <= uw_done_valid && burst_valid;
        end
    end

    always @(posedge clk) begin
        bdone_slot_reg <= burst_slot;
        bdone_resp_reg <= uw_done_resp;
    end

    assign bdone_valid = bdone_valid_reg;
    assign bdone_slot  = bdone_slot_reg;
    assign bdone_resp  = bdone_resp_reg;

    wire unused_bits = |{burst_ready, burst_count, addr_reg[5:0], state_addr_reg[1:0]};

endmodule
