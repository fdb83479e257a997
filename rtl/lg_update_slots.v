`include "lg_defines.vh"

// Slot table of the update unit. Each of the eight slots follows one index
// from allocation through its gradient and state reads, its lookup, the row
// computation, the writes and the invalidation to its hazard release, and
// raises a request wherever it needs an arbiter of lg_update_ctl. It also
// feeds the data half with slot starts, gradient beats and state words.
module lg_update_slots #(
    parameter JOB_W = `LG_JOB_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort_valid,
    input  wire [`LG_NUM_QUEUES-1:0] abort_mask,
    input  wire [`LG_NUM_QUEUES-1:0] abort_active,
    output wire [`LG_NUM_QUEUES-1:0] slot_q_busy,
    // Allocation from the front end head
    input  wire                      alloc,
    input  wire [               1:0] ix_ctx,
    input  wire [         JOB_W-1:0] ix_job,
    input  wire [     `LG_POS_W-1:0] ix_pos,
    input  wire [     `LG_KEY_W-1:0] ix_key,
    input  wire [    `LG_ADDR_W-1:0] ix_row_addr,
    input  wire [    `LG_ADDR_W-1:0] ix_grad_addr,
    input  wire [    `LG_ADDR_W-1:0] ix_state_addr,
    input  wire [   `LG_BEATS_W-1:0] ix_row_beats,
    input  wire [   `LG_BEATS_W-1:0] ix_grad_beats,
    input  wire                      ix_adagrad,
    output reg                       slot_free,
    output reg  [   `LG_USLOT_W-1:0] slot_pick,
    // Gradient and state reads
    output wire [`LG_NUM_USLOTS-1:0] want_grad,
    output wire [`LG_NUM_USLOTS-1:0] want_state,
    input  wire                      su_grad_load,
    input  wire                      su_state_load,
    input  wire [   `LG_USLOT_W-1:0] su_slot,
    output wire [    `LG_ADDR_W-1:0] su_slot_addr,
    output wire [   `LG_BEATS_W-1:0] su_slot_beats,
    output wire [  `LG_SR_TAG_W-1:0] su_slot_tag,
    output wire [   `LG_QUEUE_W-1:0] su_slot_queue,
    input  wire                      beat_valid,
    input  wire [  `LG_SR_TAG_W-2:0] beat_tag,
    input  wire [    `LG_DATA_W-1:0] beat_data,
    input  wire [               1:0] beat_resp,
    input  wire                      beat_last,
    // Lookup
    output wire [`LG_NUM_USLOTS-1:0] want_lookup,
    input  wire                      ul_load,
    input  wire [   `LG_USLOT_W-1:0] ul_index,
    output wire [         JOB_W-1:0] lookup_job,
    output wire [     `LG_KEY_W-1:0] lookup_key,
    output wire [   `LG_BEATS_W-1:0] lookup_beats,
    input  wire                      haz_take_valid,
    input  wire [   `LG_USLOT_W-1:0] haz_take_slot,
    input  wire [`LG_NUM_USLOTS-1:0] haz_write_ok,
    input  wire                      cv_take,
    input  wire [   `LG_USLOT_W-1:0] cv_uslot,
    input  wire                      cv_last,
    input  wire                      cv_end,
    input  wire [               1:0] cv_resp,
    // Writes
    output wire [`LG_NUM_USLOTS-1:0] want_write,
    input  wire                      wr_take,
    input  wire [   `LG_USLOT_W-1:0] wr_index,
    output wire [    `LG_ADDR_W-1:0] write_addr,
    output wire [   `LG_BEATS_W-1:0] write_beats,
    output wire                      write_state,
    output wire [    `LG_ADDR_W-1:0] write_state_addr,
    output wire [              31:0] write_state_value,
    input  wire                      sent_valid,
    input  wire [   `LG_USLOT_W-1:0] sent_slot,
    input  wire                      sent_final,
    input  wire                      bdone_valid,
    input  wire [   `LG_USLOT_W-1:0] bdone_slot,
    input  wire [               1:0] bdone_resp,
    // Invalidation
    output wire [`LG_NUM_USLOTS-1:0] want_inv,
    input  wire                      inv_load,
    input  wire [   `LG_USLOT_W-1:0] inv_index,
    input  wire                      inv_take,
    input  wire [   `LG_USLOT_W-1:0] inv_take_slot,
    output wire [     `LG_KEY_W-1:0] inv_key,
    // Cancel and release
    output wire [`LG_NUM_USLOTS-1:0] want_cancel,
    output wire [`LG_NUM_USLOTS-1:0] want_release,
    input  wire                      cancel_any,
    input  wire [   `LG_USLOT_W-1:0] cancel_index,
    input  wire                      release_any,
    input  wire [   `LG_USLOT_W-1:0] release_index,
    // Slot ends
    output wire [`LG_NUM_USLOTS-1:0] end_request,
    output wire [`LG_NUM_USLOTS-1:0] end_record,
    input  wire                      end_go,
    input  wire [   `LG_USLOT_W-1:0] end_index,
    output wire [               1:0] end_ctx,
    output wire [         JOB_W-1:0] end_job,
    output wire [     `LG_POS_W-1:0] end_pos,
    output wire [      `LG_EC_W-1:0] end_cause,
    output wire [               1:0] end_resp,
    // Data half
    output wire                      sd_start_valid,
    output wire [   `LG_USLOT_W-1:0] sd_start_slot,
    output wire [         JOB_W-1:0] sd_start_job,
    output wire [               5:0] sd_start_grad_offset,
    output wire [               5:0] sd_start_row_offset,
    output wire                      sd_grad_valid,
    output wire [   `LG_USLOT_W-1:0] sd_grad_slot,
    output wire [   `LG_BEATS_W-1:0] sd_grad_beat,
    output wire [    `LG_DATA_W-1:0] sd_grad_data,
    output wire                      sd_grad_done_valid,
    output wire [   `LG_USLOT_W-1:0] sd_grad_done_slot,
    output wire                      sd_state_valid,
    output wire [   `LG_USLOT_W-1:0] sd_state_slot,
    output wire [              31:0] sd_state_value,
    input  wire                      ds_step_valid,
    input  wire [   `LG_USLOT_W-1:0] ds_step_slot,
    input  wire                      ds_done_valid,
    input  wire [   `LG_USLOT_W-1:0] ds_done_slot,
    input  wire [              31:0] ds_done_state
);

    localparam NS = `LG_NUM_USLOTS;
    localparam SW = `LG_USLOT_W;

    // Stream-read request number of the state word
    localparam [3:0] REQ_STATE = 4'hF;

    integer i;
    genvar g;

    // Response beats of the slots
    wire [         SW-1:0] beat_slot = beat_tag[6:4];
    wire [            3:0] beat_req = beat_tag[3:0];
    wire                   beat_state = beat_valid && (beat_req == REQ_STATE);
    wire                   beat_grad = beat_valid && (beat_req != REQ_STATE);
    wire                   beat_bad = beat_resp[1];

    // Slot registers
    reg  [         NS-1:0] busy_reg;
    reg  [         NS-1:0] released_reg;
    reg  [         NS-1:0] cancelled_reg;
    reg  [            1:0] ctx_reg                                            [0:NS-1];
    reg  [      JOB_W-1:0] job_reg                                            [0:NS-1];
    reg  [  `LG_POS_W-1:0] pos_reg                                            [0:NS-1];
    reg  [  `LG_KEY_W-1:0] key_reg                                            [0:NS-1];
    reg  [ `LG_ADDR_W-1:0] row_addr_reg                                       [0:NS-1];
    reg  [ `LG_ADDR_W-1:0] state_addr_reg                                     [0:NS-1];
    reg  [ `LG_ADDR_W-1:0] grad_addr_reg                                      [0:NS-1];
    reg  [`LG_BEATS_W-1:0] row_beats_reg                                      [0:NS-1];
    reg  [`LG_BEATS_W-1:0] grad_left_reg                                      [0:NS-1];
    reg  [`LG_BEATS_W-1:0] grad_total_reg                                     [0:NS-1];
    reg  [`LG_BEATS_W-1:0] grad_recv_reg                                      [0:NS-1];
    reg  [            2:0] grad_phase_reg                                     [0:NS-1];
    reg  [            3:0] grad_req_reg                                       [0:NS-1];
    reg  [           26:0] grad_count_reg                                     [0:NS-1];
    reg  [         NS-1:0] adagrad_reg;
    reg  [         NS-1:0] err_reg;
    reg  [         NS-1:0] aborted_reg;
    reg  [   `LG_EC_W-1:0] err_cause_reg                                      [0:NS-1];
    reg  [            1:0] err_resp_reg                                       [0:NS-1];
    reg  [         NS-1:0] werr_reg;
    reg  [            1:0] wresp_reg                                          [0:NS-1];
    reg  [           31:0] state_val_reg                                      [0:NS-1];

    // Lowest free slot
    always @(*) begin
        slot_free = 1'b0;
        slot_pick = {SW{1'b0}};
        for (i = NS - 1; i >= 0; i = i - 1) begin
            if (!busy_reg[i]) begin
                slot_free = 1'b1;
                slot_pick = i[SW-1:0];
            end
        end
    end

    // Per-slot progress and requests
    reg  [NS-1:0] stepped_reg;
    reg  [NS-1:0] state_sent_reg;
    reg  [NS-1:0] state_out_reg;
    reg  [NS-1:0] lookup_sent_reg;
    reg  [NS-1:0] taken_reg;
    reg  [NS-1:0] delivered_reg;
    reg  [NS-1:0] computed_reg;
    reg  [NS-1:0] write_started_reg;
    reg  [NS-1:0] write_sent_reg;
    reg  [NS-1:0] inv_sent_reg;
    reg  [NS-1:0] inv_done_reg;
    reg  [NS-1:0] ended_reg;
    reg  [   3:0] grad_out_reg                                                         [0:NS-1];
    reg  [   1:0] bursts_out_reg                                                       [0:NS-1];
    reg  [NS-1:0] dep_reg                                                              [0:NS-1];

    // A cancelled slot whose lookup is out still counts until its release,
    // because its take can reach the hazard table after a later slot of the
    // same row issues its own lookup.
    wire [NS-1:0] live = busy_reg & ~released_reg & (~cancelled_reg | lookup_sent_reg);

    // Older live slots with the same key
    reg  [NS-1:0] key_match;

    always @(*) begin
        for (i = 0; i < NS; i = i + 1) begin
            key_match[i] = live[i] && (key_reg[i] == ix_key);
        end
    end

    wire [NS-1:0] eligible;
    wire [NS-1:0] stop;
    wire [NS-1:0] write_done;
    wire [NS-1:0] drained;
    wire [NS-1:0] row_owed;
    wire [NS-1:0] settled;
    wire [   3:0] grad_next  [0:NS-1];

    generate
        for (g = 0; g < NS; g = g + 1) begin : g_want
            wire [3:0] block_room = 4'd8 - {1'b0, grad_addr_reg[g][8:6]};

            assign grad_next[g]    = (grad_left_reg[g] < {3'd0, block_room}) ? grad_left_reg[g][3:0] : block_room;
            assign eligible[g] = busy_reg[g] && ((dep_reg[g] & live) == {NS{1'b0}});
            assign stop[g] = cancelled_reg[g] || err_reg[g] || aborted_reg[g];
            assign want_grad[g]    = busy_reg[g] && !stop[g] && (grad_left_reg[g] != {`LG_BEATS_W{1'b0}})
                                     && (grad_out_reg[g] != 4'hF);
            assign want_state[g]   = busy_reg[g] && adagrad_reg[g] && eligible[g] && !state_sent_reg[g] && !stop[g];
            assign want_lookup[g]  = busy_reg[g] && eligible[g] && !lookup_sent_reg[g] && !stop[g] && (stepped_reg[g]
                || (adagrad_reg[g] && (grad_recv_reg[g] == grad_total_reg[g]) && state_sent_reg[g] && !state_out_reg[g]));
            assign want_write[g]   = busy_reg[g] && computed_reg[g] && taken_reg[g] && haz_write_ok[g]
                                     && !write_started_reg[g] && !stop[g];
            assign want_cancel[g]  = busy_reg[g] && (err_reg[g] || aborted_reg[g]) && !write_started_reg[g]
                                     && !cancelled_reg[g];
            assign write_done[g] = write_sent_reg[g] && (bursts_out_reg[g] == 2'd0);
            assign want_inv[g]     = busy_reg[g] && !cancelled_reg[g] && write_done[g] && !inv_sent_reg[g];
            assign want_release[g] = busy_reg[g] && taken_reg[g] && !released_reg[g]
                                     && (cancelled_reg[g] || (write_done[g] && inv_done_reg[g]));
            assign row_owed[g] = lookup_sent_reg[g] && !delivered_reg[g];
            assign drained[g] = (grad_out_reg[g] == 4'd0) && !state_out_reg[g] && (!lookup_sent_reg[g] || taken_reg[g]);
            assign settled[g] = drained[g] && (!taken_reg[g] || released_reg[g]);
            assign end_request[g]  = busy_reg[g] && !ended_reg[g] && (cancelled_reg[g] ?
                                     (settled[g] && (aborted_reg[g] || !row_owed[g])) : released_reg[g]);
            assign end_record[g] = cancelled_reg[g] || werr_reg[g];
        end
    endgenerate

    // Gradient beats and state words to the data half
    wire [2:0] beat_count = grad_count_reg[beat_slot][beat_req*3+:3];
    wire [`LG_BEATS_W-1:0] beat_base = (beat_req == 4'd0) ? {`LG_BEATS_W{1'b0}} :
                                       ({beat_req, 3'b000} - {4'd0, grad_phase_reg[beat_slot]});
    wire beat_final = ((grad_recv_reg[beat_slot] + 1'b1) == grad_total_reg[beat_slot]);
    wire beat_forward = beat_grad && busy_reg[beat_slot] && !cancelled_reg[beat_slot];

    reg sd_grad_valid_reg;
    reg sd_grad_final_reg;
    reg [SW-1:0] sd_grad_slot_reg;
    reg [`LG_BEATS_W-1:0] sd_grad_beat_reg;
    reg [`LG_DATA_W-1:0] sd_grad_data_reg;
    reg sd_grad_done_reg;
    reg [SW-1:0] sd_grad_done_slot_reg;
    reg sd_state_valid_reg;
    reg [SW-1:0] sd_state_slot_reg;
    reg [31:0] sd_state_value_reg;

    wire [3:0] state_lane = state_addr_reg[beat_slot][5:2];

    always @(posedge clk) begin
        if (!rst_n) begin
            sd_grad_valid_reg  <= 1'b0;
            sd_grad_done_reg   <= 1'b0;
            sd_state_valid_reg <= 1'b0;
        end else begin
            sd_grad_valid_reg <= beat_forward;
            sd_grad_done_reg   <= sd_grad_valid_reg && sd_grad_final_reg && !cancelled_reg[sd_grad_slot_reg]
                                  && !err_reg[sd_grad_slot_reg];
            sd_state_valid_reg <= beat_state && busy_reg[beat_slot] && !cancelled_reg[beat_slot] && !beat_bad;
        end
    end

    always @(posedge clk) begin
        sd_grad_final_reg     <= beat_final && !beat_bad;
        sd_grad_slot_reg      <= beat_slot;
        sd_grad_beat_reg      <= beat_base + {4'd0, beat_count};
        sd_grad_data_reg      <= beat_data;
        sd_grad_done_slot_reg <= sd_grad_slot_reg;
        sd_state_slot_reg     <= beat_slot;
        sd_state_value_reg    <= beat_data[state_lane*32+:32];
    end

    assign sd_grad_valid      = sd_grad_valid_reg;
    assign sd_grad_slot       = sd_grad_slot_reg;
    assign sd_grad_beat       = sd_grad_beat_reg;
    assign sd_grad_data       = sd_grad_data_reg;
    assign sd_grad_done_valid = sd_grad_done_reg;
    assign sd_grad_done_slot  = sd_grad_done_slot_reg;
    assign sd_state_valid     = sd_state_valid_reg;
    assign sd_state_slot      = sd_state_slot_reg;
    assign sd_state_value     = sd_state_value_reg;

    // Slot start
    reg             sd_start_valid_reg;
    reg [   SW-1:0] sd_start_slot_reg;
    reg [JOB_W-1:0] sd_start_job_reg;
    reg [      5:0] sd_start_grad_reg;
    reg [      5:0] sd_start_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sd_start_valid_reg <= 1'b0;
        end else begin
            sd_start_valid_reg <= alloc;
        end
    end

    always @(posedge clk) begin
        sd_start_slot_reg <= slot_pick;
        sd_start_job_reg  <= ix_job;
        sd_start_grad_reg <= ix_grad_addr[5:0];
        sd_start_row_reg  <= ix_row_addr[5:0];
    end

    assign sd_start_valid       = sd_start_valid_reg;
    assign sd_start_slot        = sd_start_slot_reg;
    assign sd_start_job         = sd_start_job_reg;
    assign sd_start_grad_offset = sd_start_grad_reg;
    assign sd_start_row_offset  = sd_start_row_reg;

    // Slot state
    generate
        for (g = 0; g < NS; g = g + 1) begin : g_slot
            localparam [SW-1:0] ID = g;

            wire alloc_hit = alloc && (slot_pick == ID);
            wire end_hit = end_go && (end_index == ID);
            wire grad_issue = su_grad_load && (su_slot == ID);
            wire state_issue = su_state_load && (su_slot == ID);
            wire grad_hit = beat_grad && (beat_slot == ID);
            wire state_hit = beat_state && (beat_slot == ID);
            wire step_hit = ds_step_valid && (ds_step_slot == ID);
            wire done_hit = ds_done_valid && (ds_done_slot == ID);
            wire lookup_hit = ul_load && (ul_index == ID);
            wire take_hit = haz_take_valid && (haz_take_slot == ID);
            wire cv_hit = cv_take && (cv_uslot == ID) && (cv_last || cv_end);
            wire row_failed = cv_take && (cv_uslot == ID) && cv_end;
            wire write_hit = wr_take && (wr_index == ID);
            wire sent_hit = sent_valid && (sent_slot == ID);
            wire bdone_hit = bdone_valid && (bdone_slot == ID);
            wire inv_load_hit = inv_load && (inv_index == ID);
            wire inv_take_hit = inv_take && (inv_take_slot == ID);
            wire cancel_hit = cancel_any && (cancel_index == ID);
            wire release_hit = release_any && (release_index == ID);
            wire abort_hit = busy_reg[g] && ((abort_valid && abort_mask[job_reg[g][JOB_W-1:1]]) ||
                abort_active[job_reg[g][JOB_W-1:1]]);
            wire grad_failed = grad_hit && beat_bad;
            wire state_failed = state_hit && beat_bad;
            wire new_error = (grad_failed || state_failed || row_failed) && !cancelled_reg[g] && !aborted_reg[g];

            always @(posedge clk) begin
                if (!rst_n || alloc_hit) begin
                    busy_reg[g]          <= rst_n;
                    released_reg[g]      <= 1'b0;
                    cancelled_reg[g]     <= 1'b0;
                    err_reg[g]           <= 1'b0;
                    aborted_reg[g]       <= 1'b0;
                    werr_reg[g]          <= 1'b0;
                    stepped_reg[g]       <= 1'b0;
                    state_sent_reg[g]    <= 1'b0;
                    state_out_reg[g]     <= 1'b0;
                    lookup_sent_reg[g]   <= 1'b0;
                    taken_reg[g]         <= 1'b0;
                    delivered_reg[g]     <= 1'b0;
                    computed_reg[g]      <= 1'b0;
                    write_started_reg[g] <= 1'b0;
                    write_sent_reg[g]    <= 1'b0;
                    inv_sent_reg[g]      <= 1'b0;
                    inv_done_reg[g]      <= 1'b0;
                    ended_reg[g]         <= 1'b0;
                    grad_out_reg[g]      <= 4'd0;
                    bursts_out_reg[g]    <= 2'd0;
                    grad_left_reg[g]     <= rst_n ? ix_grad_beats : {`LG_BEATS_W{1'b0}};
                    dep_reg[g]           <= rst_n ? key_match : {NS{1'b0}};
                end else begin
                    if ((end_hit || ended_reg[g]) && !row_owed[g]) begin
                        busy_reg[g] <= 1'b0;
                    end
                    if (end_hit) begin
                        ended_reg[g] <= 1'b1;
                    end
                    if (release_hit) begin
                        released_reg[g] <= 1'b1;
                    end
                    if (cancel_hit) begin
                        cancelled_reg[g] <= 1'b1;
                    end
                    if (new_error && !err_reg[g]) begin
                        err_reg[g] <= 1'b1;
                    end
                    if (abort_hit) begin
                        aborted_reg[g] <= 1'b1;
                    end
                    if (bdone_hit && bdone_resp[1]) begin
                        werr_reg[g] <= 1'b1;
                    end
                    if (step_hit && !cancelled_reg[g]) begin
                        stepped_reg[g] <= 1'b1;
                    end
                    if (state_issue) begin
                        state_sent_reg[g] <= 1'b1;
                        state_out_reg[g]  <= 1'b1;
                    end else if (state_hit) begin
                        state_out_reg[g] <= 1'b0;
                    end
                    if (lookup_hit) begin
                        lookup_sent_reg[g] <= 1'b1;
                    end
                    if (take_hit) begin
                        taken_reg[g] <= 1'b1;
                    end
                    if (cv_hit) begin
                        delivered_reg[g] <= 1'b1;
                    end
                    if (done_hit && !cancelled_reg[g]) begin
                        computed_reg[g] <= 1'b1;
                    end
                    if (write_hit) begin
                        write_started_reg[g] <= 1'b1;
                    end
                    if (sent_hit && sent_final) begin
                        write_sent_reg[g] <= 1'b1;
                    end
                    if (inv_load_hit) begin
                        inv_sent_reg[g] <= 1'b1;
                    end
                    if (inv_take_hit) begin
                        inv_done_reg[g] <= 1'b1;
                    end
                    grad_out_reg[g] <= grad_out_reg[g] + {3'd0, grad_issue} - {3'd0, grad_hit && beat_last};
                    bursts_out_reg[g] <= bursts_out_reg[g] + {1'b0, sent_hit} - {1'b0, bdone_hit};
                    if (grad_issue) begin
                        grad_left_reg[g] <= grad_left_reg[g] - {3'd0, grad_next[g]};
                    end
                    dep_reg[g] <= dep_reg[g] & live;
                end
            end

            always @(posedge clk) begin
                if (alloc_hit) begin
                    ctx_reg[g]        <= ix_ctx;
                    job_reg[g]        <= ix_job;
                    pos_reg[g]        <= ix_pos;
                    key_reg[g]        <= ix_key;
                    row_addr_reg[g]   <= ix_row_addr;
                    state_addr_reg[g] <= ix_state_addr;
                    grad_addr_reg[g]  <= {ix_grad_addr[`LG_ADDR_W-1:6], 6'd0};
                    grad_phase_reg[g] <= ix_grad_addr[8:6];
                    grad_req_reg[g]   <= 4'd0;
                    grad_total_reg[g] <= ix_grad_beats;
                    grad_recv_reg[g]  <= {`LG_BEATS_W{1'b0}};
                    grad_count_reg[g] <= 27'd0;
                    row_beats_reg[g]  <= ix_row_beats;
                    adagrad_reg[g]    <= ix_adagrad;
                end else begin
                    if (grad_issue) begin
                        grad_addr_reg[g] <= {grad_addr_reg[g][`LG_ADDR_W-1:9] + 1'b1, 9'd0};
                        grad_req_reg[g]  <= grad_req_reg[g] + 4'd1;
                    end
                    if (grad_hit) begin
                        grad_recv_reg[g]                 <= grad_recv_reg[g] + 1'b1;
                        grad_count_reg[g][beat_req*3+:3] <= beat_count + 3'd1;
                    end
                end
                if (new_error && !err_reg[g]) begin
                    err_cause_reg[g] <= (grad_failed) ? `LG_EC_INDEX_READ : `LG_EC_ROW_READ;
                    err_resp_reg[g]  <= row_failed ? cv_resp : beat_resp;
                end
                if (bdone_hit && bdone_resp[1] && !werr_reg[g]) begin
                    wresp_reg[g] <= bdone_resp;
                end
                if (done_hit) begin
                    state_val_reg[g] <= ds_done_state;
                end
            end
        end
    endgenerate

    // Fields of the slots that the arbiters picked
    wire su_is_state = want_state[su_slot];

    assign su_slot_addr = su_is_state ? {state_addr_reg[su_slot][`LG_ADDR_W-1:6], 6'd0} :
        {grad_addr_reg[su_slot][`LG_ADDR_W-1:6], 6'd0};
    assign su_slot_beats = su_is_state ? 7'd1 : {3'd0, grad_next[su_slot]};
    assign su_slot_tag = {1'b0, su_slot, su_is_state ? REQ_STATE : grad_req_reg[su_slot]};
    assign su_slot_queue = job_reg[su_slot][JOB_W-1:1];

    assign lookup_job = job_reg[ul_index];
    assign lookup_key = key_reg[ul_index];
    assign lookup_beats = row_beats_reg[ul_index];

    assign write_addr = row_addr_reg[wr_index];
    assign write_beats = row_beats_reg[wr_index];
    assign write_state = adagrad_reg[wr_index];
    assign write_state_addr = state_addr_reg[wr_index];
    assign write_state_value = state_val_reg[wr_index];

    assign inv_key = key_reg[inv_index];

    assign end_ctx = ctx_reg[end_index];
    assign end_job = job_reg[end_index];
    assign end_pos = pos_reg[end_index];
    assign end_cause = cancelled_reg[end_index] ?
        (err_reg[end_index] ? err_cause_reg[end_index] : `LG_EC_ABORTED) : `LG_EC_WRITE;
    assign end_resp = cancelled_reg[end_index] ? (err_reg[end_index] ? err_resp_reg[end_index] : 2'b00) :
        wresp_reg[end_index];

    // Queues held by a slot. A slot of an aborted queue hands over its record
    // before its row comes, and then waits for the row as the unit's own,
    // because rows are matched to slots by number alone and the slot must
    // not be reused before that row is gone.
    reg [`LG_NUM_QUEUES-1:0] q_busy;

    always @(*) begin
        q_busy = {`LG_NUM_QUEUES{1'b0}};
        for (i = 0; i < NS; i = i + 1) begin
            if (busy_reg[i] && !ended_reg[i]) begin
                q_busy[job_reg[i][JOB_W-1:1]] = 1'b1;
            end
        end
    end

    assign slot_q_busy = q_busy;

endmodule
