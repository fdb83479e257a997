`include "lg_defines.vh"

// Reorder windows of the eight bag lanes, 64 slots each, with the slot
// states in flops. Each lane's candidate is registered: its next slot in
// STRICT, its oldest ready slot in RELAXED, or whatever a lane whose bag has
// ended early must drop. A lane is offered only while its row context in
// delivery is free, so a candidate is never used one cycle stale. Slots leave
// in issue order, which keeps the open-slot count in lg_index a correct bound.
// Walked update waiters queue in a FIFO of their own and take turns with the
// lanes for the update context in delivery. A walked waiter of a draining lane
// or of a bank its lane has left never touches a slot and goes straight to a
// small drop FIFO, which gives its dd. Lanes of an aborted queue are
// selected ahead of every other lane and of the update rows.
module lg_assemble_window #(
    parameter NUM_JOBS  = `LG_NUM_JOBS,
    parameter JOB_W     = `LG_JOB_W,
    parameter WIN_SLOTS = `LG_WIN_SLOTS,
    parameter WIN_W     = `LG_WIN_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       abort_valid,
    input  wire [ `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [ `LG_NUM_QUEUES-1:0] assemble_q_busy,
    input  wire                       jctx_valid,
    input  wire [          JOB_W-1:0] jctx_job,
    input  wire [       `LG_XA_W-1:0] jctx_info,
    input  wire [       NUM_JOBS-1:0] job_valid,
    input  wire                       frm_valid,
    input  wire [     `LG_LANE_W-1:0] frm_lane,
    input  wire [          JOB_W-1:0] frm_job,
    input  wire                       frm_bank,
    input  wire                       win_valid,
    input  wire [     `LG_LANE_W-1:0] win_lane,
    input  wire [          WIN_W-1:0] win_slot,
    input  wire                       win_end,
    input  wire [               31:0] win_weight,
    input  wire [                5:0] win_offset,
    input  wire [   `LG_BAGLEN_W-1:0] win_count,
    input  wire [       `LG_EC_W-1:0] win_cause,
    input  wire [                1:0] win_resp,
    input  wire [      `LG_POS_W-1:0] win_pos,
    input  wire                       ul_valid,
    input  wire                       ul_ready,
    input  wire [    `LG_USLOT_W-1:0] ul_slot,
    input  wire [          JOB_W-1:0] ul_job,
    input  wire [                5:0] ul_row_low,
    input  wire                       wk_valid,
    output wire                       wk_ready,
    input  wire [   `LG_WAITER_W-1:0] wk_waiter,
    input  wire [    `LG_ENTRY_W-1:0] wk_entry,
    input  wire [    `LG_CHUNK_W-1:0] wk_chunk,
    input  wire                       wk_error,
    input  wire [                1:0] wk_resp,
    output wire [  `LG_NUM_LANES-1:0] win_retire,
    output wire [  `LG_NUM_LANES-1:0] lane_stop,
    output wire [2*`LG_NUM_LANES-1:0] lane_bank_idle,
    input  wire                       out_valid,
    input  wire [     `LG_LANE_W-1:0] out_lane,
    input  wire                       out_update,
    input  wire [  `LG_NUM_LANES-1:0] lane_ready,
    input  wire                       update_ready,
    output wire [  `LG_NUM_LANES-1:0] lane_abort,
    output wire                       sel_valid,
    output wire                       sel_update,
    output wire [    `LG_USLOT_W-1:0] sel_uslot,
    output wire [                1:0] sel_kind,
    output wire [     `LG_LANE_W-1:0] sel_lane,
    output wire [          WIN_W-1:0] sel_slot,
    output wire                       drop_valid,
    input  wire                       drop_ready,
    output wire [    `LG_ENTRY_W-1:0] drop_entry,
    output wire [          JOB_W-1:0] sel_job,
    output wire [      `LG_FMT_W-1:0] sel_fmt,
    output wire [      `LG_DIM_W-1:0] sel_dim,
    output wire                       sel_first,
    output wire                       sel_has_entry,
    output wire [   `LG_BAGLEN_W-1:0] sel_count,
    output wire [       `LG_EC_W-1:0] sel_cause,
    output wire [                1:0] sel_resp,
    output wire [      `LG_POS_W-1:0] sel_pos,
    output wire [    `LG_ENTRY_W-1:0] slot_entry,
    output wire [    `LG_CHUNK_W-1:0] slot_chunk,
    output wire [                1:0] slot_resp,
    output wire [               31:0] slot_weight,
    output wire [                5:0] slot_offset,
    input  wire                       done_valid,
    input  wire [     `LG_LANE_W-1:0] done_lane,
    input  wire [          WIN_W-1:0] done_slot
);

    // Slot states
    localparam ST_EMPTY = 3'd0;
    localparam ST_OPEN = 3'd1;
    localparam ST_READY = 3'd2;
    localparam ST_ERROR = 3'd3;
    localparam ST_END = 3'd4;
    localparam ST_BUSY = 3'd5;
    localparam ST_DONE = 3'd6;

    // Delivery item kinds
    localparam KIND_ROW = 2'd0;
    localparam KIND_END = 2'd1;
    localparam KIND_ERROR = 2'd2;
    localparam KIND_DROP = 2'd3;

    localparam NUM_SLOTS = `LG_NUM_LANES * WIN_SLOTS;
    localparam SLOT_ID_W = `LG_LANE_W + WIN_W;
    localparam COUNT_W = WIN_W + 1;

    integer                     i;

    wire    [  3*NUM_SLOTS-1:0] slot_state;

    // Lane registers
    reg     [        JOB_W-1:0] lane_job_reg                              [0:`LG_NUM_LANES-1];
    reg     [    `LG_FMT_W-1:0] lane_fmt_reg                              [0:`LG_NUM_LANES-1];
    reg     [    `LG_DIM_W-1:0] lane_dim_reg                              [0:`LG_NUM_LANES-1];
    reg     [`LG_NUM_LANES-1:0] lane_relaxed_reg;
    reg     [`LG_NUM_LANES-1:0] lane_fresh_reg;
    reg     [`LG_NUM_LANES-1:0] lane_drop_reg;
    reg     [`LG_NUM_LANES-1:0] lane_abort_reg;
    reg     [`LG_NUM_LANES-1:0] lane_stop_reg;
    reg     [`LG_NUM_LANES-1:0] lane_first_reg;
    reg     [`LG_NUM_LANES-1:0] lane_end_valid_reg;
    reg     [        WIN_W-1:0] lane_head_reg                             [0:`LG_NUM_LANES-1];
    reg     [        WIN_W-1:0] lane_next_reg                             [0:`LG_NUM_LANES-1];
    reg     [      COUNT_W-1:0] lane_pending_reg                          [0:`LG_NUM_LANES-1];
    reg     [      COUNT_W-1:0] lane_count_reg                            [0:`LG_NUM_LANES-1];
    reg     [ `LG_BAGLEN_W-1:0] lane_ordinal_reg                          [0:`LG_NUM_LANES-1];
    reg     [        WIN_W-1:0] lane_end_slot_reg                         [0:`LG_NUM_LANES-1];
    reg     [ `LG_BAGLEN_W-1:0] lane_end_count_reg                        [0:`LG_NUM_LANES-1];
    reg     [     `LG_EC_W-1:0] lane_end_cause_reg                        [0:`LG_NUM_LANES-1];
    reg     [              1:0] lane_end_resp_reg                         [0:`LG_NUM_LANES-1];
    reg     [    `LG_POS_W-1:0] lane_end_pos_reg                          [0:`LG_NUM_LANES-1];

    // Per-lane candidates, registered
    reg     [`LG_NUM_LANES-1:0] cand_valid_reg;
    reg     [              1:0] cand_kind_reg                             [0:`LG_NUM_LANES-1];
    reg     [        WIN_W-1:0] cand_slot_reg                             [0:`LG_NUM_LANES-1];
    reg     [`LG_NUM_LANES-1:0] cand_pending_reg;
    wire    [`LG_NUM_LANES-1:0] lane_retire;

    // Lane choice. While a lane of an aborted queue has a candidate, only
    // such lanes are offered and the update rows wait, so that the drops of
    // an abort never queue behind rows of running queues.
    wire    [`LG_NUM_LANES-1:0] lane_grant;
    wire    [   `LG_LANE_W-1:0] lane_pick;
    wire                        lane_any;
    wire                        update_pick;
    wire                        sel_fire = lane_any && !update_pick;
    wire    [`LG_NUM_LANES-1:0] lane_offer = cand_valid_reg & lane_ready;
    wire    [`LG_NUM_LANES-1:0] abort_offer = lane_offer & lane_abort_reg;
    wire                        abort_any = |abort_offer;

    lg_rr_arb #(
        .N    (`LG_NUM_LANES),
        .IDX_W(`LG_LANE_W)
    ) u_lane_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (abort_any ? abort_offer : lane_offer),
        .advance    (sel_fire),
        .grant      (lane_grant),
        .grant_index(lane_pick),
        .grant_valid(lane_any)
    );

    // Walk
    reg [`LG_NUM_LANES-1:0] lane_bank_reg;
    reg drop_room_reg;
    wire update_in_ready;
    wire wk_update = wk_waiter[`LG_WAITER_W-1];
    wire [`LG_LANE_W-1:0] wk_lane = wk_waiter[`LG_WAITER_W-2-:`LG_LANE_W];
    wire wk_bank = wk_waiter[WIN_W];
    wire [SLOT_ID_W-1:0] wk_id = {wk_lane, wk_waiter[WIN_W-1:0]};
    wire wk_framed = frm_valid && frm_lane == wk_lane;
    wire wk_left = lane_drop_reg[wk_lane] || wk_bank != lane_bank_reg[wk_lane] || wk_framed;
    wire wk_take = wk_valid && (wk_update ? update_in_ready : drop_room_reg);
    wire wk_lane_take = wk_take && !wk_update;
    wire wk_slot_take = wk_lane_take && !wk_left;
    wire wk_drop = wk_lane_take && wk_left;

    // Lane waiters never wait on the lane state, only on the drop FIFO's
    // registered room, so wk_ready stays off the tracker's walk start path.
    assign wk_ready = wk_update ? update_in_ready : drop_room_reg;

    // Dropped lane waiters, released on dd when delivery has none
    localparam DROP_DEPTH = 4;

    wire [2:0] drop_count;
    /* verilator lint_off UNUSEDSIGNAL */
    // Room is kept by drop_room_reg
    wire       drop_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    lg_fifo #(
        .WIDTH (`LG_ENTRY_W),
        .DEPTH (DROP_DEPTH),
        .ADDR_W(2)
    ) u_drop_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(wk_drop),
        .s_ready(drop_in_ready),
        .s_data (wk_entry),
        .m_valid(drop_valid),
        .m_ready(drop_ready),
        .m_data (drop_entry),
        .count  (drop_count)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            drop_room_reg <= 1'b0;
        end else begin
            drop_room_reg <= drop_count <= DROP_DEPTH[2:0] - 3'd2;
        end
    end

    // Row offset and job of each update slot, taken from its lookup. Only the
    // low six bits of base + row * stride matter for the offset.
    localparam UPD_W = `LG_USLOT_W + `LG_ENTRY_W + `LG_CHUNK_W + 1 + 2;

    reg                    ul_take_reg;
    reg  [`LG_USLOT_W-1:0] ul_slot_reg;
    reg  [      JOB_W-1:0] ul_job_reg;
    reg  [            5:0] ul_row_reg;
    reg  [      JOB_W-1:0] upd_job_reg                             [0:`LG_NUM_USLOTS-1];
    reg  [            5:0] upd_offset_reg                          [0:`LG_NUM_USLOTS-1];
    reg  [  `LG_FMT_W-1:0] upd_fmt_reg                             [0:`LG_NUM_USLOTS-1];
    reg  [  `LG_DIM_W-1:0] upd_dim_reg                             [0:`LG_NUM_USLOTS-1];

    wire [   `LG_XA_W-1:0] ul_ctx;
    wire [            5:0] ul_base = ul_ctx[`LG_XA_BASE_LO+:6];
    wire [            5:0] ul_stride = ul_ctx[`LG_XA_STRIDE_LO+:6];
    wire [            5:0] ul_product = ul_row_reg * ul_stride;

    always @(posedge clk) begin
        if (!rst_n) begin
            ul_take_reg <= 1'b0;
        end else begin
            ul_take_reg <= ul_valid && ul_ready;
        end
        ul_slot_reg <= ul_slot;
        ul_job_reg  <= ul_job;
        ul_row_reg  <= ul_row_low;
        if (ul_take_reg) begin
            upd_job_reg[ul_slot_reg]    <= ul_job_reg;
            upd_offset_reg[ul_slot_reg] <= ul_base + ul_product;
            upd_fmt_reg[ul_slot_reg]    <= ul_ctx[`LG_XA_TBL_FMT+:`LG_FMT_W];
            upd_dim_reg[ul_slot_reg]    <= ul_ctx[`LG_XA_TBL_DIM+:`LG_DIM_W];
        end
    end

    // Job contexts, read at framing and at an update lookup. An update row
    // keeps its format and dimension in its slot from the lookup on, because
    // its delivery can come after an abort has ended the job.
    wire [`LG_XA_W-1:0] frm_ctx;

    lg_job_ctx #(
        .WIDTH   (`LG_XA_W),
        .READS   (2),
        .NUM_JOBS(NUM_JOBS),
        .JOB_W   (JOB_W)
    ) u_job_ctx (
        .clk      (clk),
        .rst_n    (rst_n),
        .job_valid(job_valid),
        .wr_valid (jctx_valid),
        .wr_job   (jctx_job),
        .wr_data  (jctx_info),
        .rd_valid ({ul_take_reg, frm_valid}),
        .rd_job   ({ul_job_reg, frm_job}),
        .rd_data  ({ul_ctx, frm_ctx})
    );

    // Walked update waiters: slot, entry, first chunk, error and response
    wire             update_valid;
    wire [UPD_W-1:0] update_head;
    wire [      3:0] update_count;

    lg_fifo #(
        .WIDTH (UPD_W),
        .DEPTH (8),
        .ADDR_W(3)
    ) u_update_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(wk_valid && wk_update),
        .s_ready(update_in_ready),
        .s_data ({wk_waiter[`LG_USLOT_W-1:0], wk_entry, wk_chunk, wk_error, wk_resp}),
        .m_valid(update_valid),
        .m_ready(update_pick),
        .m_data (update_head),
        .count  (update_count)
    );

    wire [`LG_USLOT_W-1:0] head_uslot = update_head[UPD_W-1-:`LG_USLOT_W];
    wire [`LG_ENTRY_W-1:0] head_entry = update_head[UPD_W-1-`LG_USLOT_W-:`LG_ENTRY_W];
    wire [`LG_CHUNK_W-1:0] head_chunk = update_head[2+1+`LG_CHUNK_W-1-:`LG_CHUNK_W];
    wire                   head_error = update_head[2];
    wire [            1:0] head_resp = update_head[1:0];
    wire [      JOB_W-1:0] head_job = upd_job_reg[head_uslot];

    // Update rows and lane rows take turns when both wait, so neither starves
    reg                    update_turn_reg;
    wire                   update_request = update_valid && update_ready;

    assign update_pick = update_request && !abort_any && (!lane_any || update_turn_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            update_turn_reg <= 1'b0;
        end else if (update_request && lane_any) begin
            update_turn_reg <= !update_pick;
        end
    end

    // Records of a picked update row, shown in the next cycle like the slot RAMs'
    reg                   s1_update_reg;
    reg [`LG_ENTRY_W-1:0] s1_update_entry_reg;
    reg [`LG_CHUNK_W-1:0] s1_update_chunk_reg;
    reg [            1:0] s1_update_resp_reg;
    reg [            5:0] s1_update_offset_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_update_reg <= 1'b0;
        end else begin
            s1_update_reg <= update_pick;
        end
        if (update_pick) begin
            s1_update_entry_reg  <= head_entry;
            s1_update_chunk_reg  <= head_chunk;
            s1_update_resp_reg   <= head_resp;
            s1_update_offset_reg <= upd_offset_reg[head_uslot];
        end
    end

    // Slot records
    wire [`LG_ENTRY_W-1:0] lane_entry;
    wire [`LG_CHUNK_W-1:0] lane_chunk;
    wire [            1:0] lane_resp;
    wire [           31:0] lane_weight;
    wire [            5:0] lane_offset;

    lg_ram_1r1w #(
        .WIDTH (32 + 6),
        .DEPTH (NUM_SLOTS),
        .ADDR_W(SLOT_ID_W),
        .GROUPS(1)
    ) u_info_ram (
        .clk    (clk),
        .wr_en  (win_valid && !win_end),
        .wr_mask(1'b1),
        .wr_addr({win_lane, win_slot}),
        .wr_data({win_weight, win_offset}),
        .rd_en  (sel_fire),
        .rd_addr({lane_pick, cand_slot_reg[lane_pick]}),
        .rd_data({lane_weight, lane_offset})
    );

    lg_ram_1r1w #(
        .WIDTH (`LG_ENTRY_W + `LG_CHUNK_W + 2),
        .DEPTH (NUM_SLOTS),
        .ADDR_W(SLOT_ID_W),
        .GROUPS(1)
    ) u_link_ram (
        .clk    (clk),
        .wr_en  (wk_slot_take),
        .wr_mask(1'b1),
        .wr_addr(wk_id),
        .wr_data({wk_entry, wk_chunk, wk_resp}),
        .rd_en  (sel_fire),
        .rd_addr({lane_pick, cand_slot_reg[lane_pick]}),
        .rd_data({lane_entry, lane_chunk, lane_resp})
    );

    assign slot_entry  = s1_update_reg ? s1_update_entry_reg : lane_entry;
    assign slot_chunk  = s1_update_reg ? s1_update_chunk_reg : lane_chunk;
    assign slot_resp   = s1_update_reg ? s1_update_resp_reg : lane_resp;
    assign slot_weight = s1_update_reg ? 32'd0 : lane_weight;
    assign slot_offset = s1_update_reg ? s1_update_offset_reg : lane_offset;

    // Slot state updates
    wire [SLOT_ID_W-1:0] win_id = {win_lane, win_slot};
    wire [SLOT_ID_W-1:0] sel_id = {lane_pick, cand_slot_reg[lane_pick]};
    wire [SLOT_ID_W-1:0] done_id = {done_lane, done_slot};

    // Each slot state is a register of its own, so synthesis never sees a
    // memory with a write port per slot.
    genvar n;
    generate
        for (n = 0; n < NUM_SLOTS; n = n + 1) begin : g_state
            localparam [SLOT_ID_W-1:0] ID = n;
            reg [2:0] state_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    state_reg <= ST_EMPTY;
                end else if (win_valid && win_id == ID) begin
                    state_reg <= win_end ? ST_END : ST_OPEN;
                end else if (frm_valid && frm_lane == ID[SLOT_ID_W-1-:`LG_LANE_W]) begin
                    state_reg <= ST_EMPTY;
                end else if (wk_slot_take && wk_id == ID) begin
                    state_reg <= wk_error ? ST_ERROR : ST_READY;
                end else if (sel_fire && sel_id == ID) begin
                    state_reg <= ST_BUSY;
                end else if (done_valid && done_id == ID) begin
                    state_reg <= ST_DONE;
                end else if (lane_retire[n/WIN_SLOTS] && lane_head_reg[n/WIN_SLOTS] == ID[WIN_W-1:0]) begin
                    state_reg <= ST_EMPTY;
                end
            end

            assign slot_state[3*n+:3] = state_reg;
        end
    endgenerate

    // Lanes
    wire [`LG_NUM_QUEUES-1:0] lane_queue_busy[0:`LG_NUM_LANES-1];
    wire [`LG_QUEUE_W-1:0] frm_queue = frm_job[JOB_W-1:1];
    wire frm_aborted = abort_valid && abort_mask[frm_queue];

    genvar l;
    generate
        for (l = 0; l < `LG_NUM_LANES; l = l + 1) begin : g_lane
            wire [WIN_SLOTS-1:0] ready_vec;
            wire [WIN_SLOTS-1:0] error_vec;
            wire [WIN_SLOTS-1:0] end_vec;
            wire [WIN_SLOTS-1:0] busy_vec;

            genvar s;
            for (s = 0; s < WIN_SLOTS; s = s + 1) begin : g_slot
                assign ready_vec[s] = slot_state[3*(l*WIN_SLOTS+s)+:3] == ST_READY;
                assign error_vec[s] = slot_state[3*(l*WIN_SLOTS+s)+:3] == ST_ERROR;
                assign end_vec[s]   = slot_state[3*(l*WIN_SLOTS+s)+:3] == ST_END;
                assign busy_vec[s]  = slot_state[3*(l*WIN_SLOTS+s)+:3] == ST_BUSY;
            end

            // Oldest candidate from the head
            wire [WIN_SLOTS-1:0] search_vec = lane_drop_reg[l] ? (ready_vec | error_vec | end_vec)
                                                                    : (ready_vec | error_vec);
            wire [2*WIN_SLOTS-1:0] search_twice = {search_vec, search_vec} >> lane_head_reg[l];
            wire [2*WIN_SLOTS-1:0] error_twice = {error_vec, error_vec} >> lane_head_reg[l];
            wire [2*WIN_SLOTS-1:0] end_twice = {end_vec, end_vec} >> lane_head_reg[l];
            reg [WIN_W-1:0] search_offset;
            reg search_found;

            always @(*) begin
                search_offset = {WIN_W{1'b0}};
                search_found  = 1'b0;
                for (i = WIN_SLOTS - 1; i >= 0; i = i - 1) begin
                    if (search_twice[i]) begin
                        search_offset = i[WIN_W-1:0];
                        search_found  = 1'b1;
                    end
                end
            end

            wire [WIN_W-1:0] oldest_slot = lane_head_reg[l] + search_offset;
            wire oldest_error = error_twice[{1'b0, search_offset}];
            wire oldest_end = end_twice[{1'b0, search_offset}];
            wire [3*WIN_SLOTS-1:0] lane_states = slot_state[3*l*WIN_SLOTS+:3*WIN_SLOTS];
            wire [2:0] next_state = lane_states[3*lane_next_reg[l]+:3];
            wire no_pending = (lane_pending_reg[l] == {COUNT_W{1'b0}});

            // A RELAXED bag that lg_index ended with an error (an out-of-range
            // index, a failed index read) needs none of its rows, so its end
            // goes at once and the lane then drops the rest, and a lookup
            // still waiting in a shared or WAIT_WRITE entry does not hold the
            // record back. A STRICT bag must report its first failure in index
            // order, so its end waits for the outcome of every earlier row.
            wire early_end = lane_relaxed_reg[l] && lane_end_valid_reg[l] &&
                (lane_end_cause_reg[l] != `LG_EC_NONE);

            reg valid_c;
            reg [1:0] kind_c;
            reg [WIN_W-1:0] slot_c;
            reg pending_c;

            always @(*) begin
                valid_c   = 1'b0;
                kind_c    = KIND_ROW;
                slot_c    = oldest_slot;
                pending_c = 1'b0;
                if (lane_drop_reg[l]) begin
                    valid_c   = search_found;
                    kind_c    = KIND_DROP;
                    pending_c = !oldest_end;
                end else if (early_end) begin
                    valid_c = 1'b1;
                    kind_c  = KIND_END;
                    slot_c  = lane_end_slot_reg[l];
                end else if (!lane_relaxed_reg[l]) begin
                    slot_c = lane_next_reg[l];
                    if (next_state == ST_READY) begin
                        valid_c   = 1'b1;
                        kind_c    = KIND_ROW;
                        pending_c = 1'b1;
                    end else if (next_state == ST_ERROR) begin
                        valid_c   = 1'b1;
                        kind_c    = KIND_ERROR;
                        pending_c = 1'b1;
                    end else if (next_state == ST_END) begin
                        valid_c = no_pending;
                        kind_c  = KIND_END;
                    end
                end else begin
                    if (search_found && oldest_error) begin
                        valid_c   = 1'b1;
                        kind_c    = KIND_ERROR;
                        pending_c = 1'b1;
                    end else if (search_found) begin
                        valid_c   = 1'b1;
                        kind_c    = KIND_ROW;
                        pending_c = 1'b1;
                    end else if (lane_end_valid_reg[l] && no_pending) begin
                        valid_c = 1'b1;
                        kind_c  = KIND_END;
                        slot_c  = lane_end_slot_reg[l];
                    end
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    cand_valid_reg[l] <= 1'b0;
                end else begin
                    cand_valid_reg[l] <= valid_c;
                end
            end

            always @(posedge clk) begin
                cand_kind_reg[l]    <= kind_c;
                cand_slot_reg[l]    <= slot_c;
                cand_pending_reg[l] <= pending_c;
            end

            // Lane state
            wire frm_hit = frm_valid && frm_lane == l;
            wire win_hit = win_valid && win_lane == l;
            wire sel_hit = sel_fire && lane_pick == l;
            wire abort_hit = abort_valid && abort_mask[lane_job_reg[l][JOB_W-1:1]];
            wire retire = lane_states[3*lane_head_reg[l]+:3] == ST_DONE;
            wire win_bank = frm_hit ? frm_bank : lane_bank_reg[l];

            assign lane_retire[l] = retire;

            // Row slots of each bank still waiting for their walk
            reg [COUNT_W-1:0] walk_count_reg[0:1];

            genvar k;
            for (k = 0; k < 2; k = k + 1) begin : g_bank
                wire opened = win_hit && !win_end && win_bank == k;
                wire walked = wk_lane_take && wk_lane == l && wk_bank == k;

                always @(posedge clk) begin
                    if (!rst_n) begin
                        walk_count_reg[k] <= {COUNT_W{1'b0}};
                    end else begin
                        walk_count_reg[k] <= walk_count_reg[k] + {{(COUNT_W - 1) {1'b0}}, opened}
                                             - {{(COUNT_W - 1) {1'b0}}, walked};
                    end
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    lane_fresh_reg[l]     <= 1'b0;
                    lane_drop_reg[l]      <= 1'b0;
                    lane_abort_reg[l]     <= 1'b0;
                    lane_stop_reg[l]      <= 1'b0;
                    lane_first_reg[l]     <= 1'b0;
                    lane_end_valid_reg[l] <= 1'b0;
                    lane_relaxed_reg[l]   <= 1'b0;
                    lane_bank_reg[l]      <= 1'b0;
                    lane_job_reg[l]       <= {JOB_W{1'b0}};
                    lane_head_reg[l]      <= {WIN_W{1'b0}};
                    lane_next_reg[l]      <= {WIN_W{1'b0}};
                    lane_pending_reg[l]   <= {COUNT_W{1'b0}};
                    lane_count_reg[l]     <= {COUNT_W{1'b0}};
                    lane_ordinal_reg[l]   <= {`LG_BAGLEN_W{1'b0}};
                end else begin
                    // Frame
                    if (frm_hit) begin
                        lane_bank_reg[l]    <= frm_bank;
                        lane_job_reg[l]     <= frm_job;
                        lane_relaxed_reg[l] <= frm_ctx[`LG_XA_RELAXED];
                    end
                    if (win_hit) begin
                        lane_fresh_reg[l] <= 1'b0;
                    end else if (frm_hit) begin
                        lane_fresh_reg[l] <= 1'b1;
                    end
                    if (frm_hit) begin
                        lane_first_reg[l] <= 1'b1;
                    end else if (sel_hit && cand_kind_reg[l] == KIND_ROW) begin
                        lane_first_reg[l] <= 1'b0;
                    end

                    // Early end and abort
                    if (frm_hit) begin
                        lane_drop_reg[l] <= frm_aborted;
                        lane_stop_reg[l] <= 1'b0;
                    end else if (sel_hit && cand_kind_reg[l] == KIND_ERROR) begin
                        lane_drop_reg[l] <= 1'b1;
                        lane_stop_reg[l] <= 1'b1;
                    end else if (sel_hit && cand_kind_reg[l] == KIND_END && lane_end_cause_reg[l] != `LG_EC_NONE) begin
                        // lg_index has ended this bag already, so no stop
                        lane_drop_reg[l] <= 1'b1;
                    end else if (abort_hit) begin
                        lane_drop_reg[l] <= 1'b1;
                    end

                    if (frm_hit) begin
                        lane_abort_reg[l] <= frm_aborted;
                    end else if (abort_hit) begin
                        lane_abort_reg[l] <= 1'b1;
                    end

                    // Pointers
                    if (win_hit && (lane_fresh_reg[l] || frm_hit)) begin
                        lane_head_reg[l]    <= win_slot;
                        lane_next_reg[l]    <= win_slot;
                        lane_ordinal_reg[l] <= {`LG_BAGLEN_W{1'b0}};
                    end else begin
                        if (retire) begin
                            lane_head_reg[l]    <= lane_head_reg[l] + 1'b1;
                            lane_ordinal_reg[l] <= lane_ordinal_reg[l] + 1'b1;
                        end
                        if (sel_hit && !lane_relaxed_reg[l] && !lane_drop_reg[l]) begin
                            lane_next_reg[l] <= lane_next_reg[l] + 1'b1;
                        end
                    end

                    // Counts, restarted by a frame because it empties the window
                    if (frm_hit) begin
                        lane_pending_reg[l] <= {{(COUNT_W - 1) {1'b0}}, win_hit && !win_end};
                        lane_count_reg[l]   <= {{(COUNT_W - 1) {1'b0}}, win_hit};
                    end else begin
                        lane_pending_reg[l] <= lane_pending_reg[l]
                                               + {{(COUNT_W - 1) {1'b0}}, win_hit && !win_end}
                                               - {{(COUNT_W - 1) {1'b0}}, sel_hit && cand_pending_reg[l]};
                        lane_count_reg[l] <= lane_count_reg[l] + {{(COUNT_W - 1) {1'b0}}, win_hit}
                                             - {{(COUNT_W - 1) {1'b0}}, retire};
                    end

                    // End marker
                    if (frm_hit) begin
                        lane_end_valid_reg[l] <= 1'b0;
                    end else if (win_hit && win_end) begin
                        lane_end_valid_reg[l] <= 1'b1;
                    end else if (sel_hit && !cand_pending_reg[l]) begin
                        lane_end_valid_reg[l] <= 1'b0;
                    end

                end
            end

            always @(posedge clk) begin
                if (frm_hit) begin
                    lane_fmt_reg[l] <= frm_ctx[`LG_XA_TBL_FMT+:`LG_FMT_W];
                    lane_dim_reg[l] <= frm_ctx[`LG_XA_TBL_DIM+:`LG_DIM_W];
                end
                if (win_hit && win_end) begin
                    lane_end_slot_reg[l]  <= win_slot;
                    lane_end_count_reg[l] <= win_count;
                    lane_end_cause_reg[l] <= win_cause;
                    lane_end_resp_reg[l]  <= win_resp;
                    lane_end_pos_reg[l]   <= win_pos;
                end
            end

            // Idle banks. The last item of a bag may still wait in the output
            // register. A draining lane's open slots may never be walked, so
            // it is clear once nothing of it is left to drop or deliver.
            wire lane_quiet = !(|(ready_vec | error_vec | end_vec | busy_vec)) && !(out_valid && !out_update && out_lane == l);
            wire lane_empty = lane_count_reg[l] == {COUNT_W{1'b0}};
            wire lane_clear = lane_quiet && (lane_empty || lane_drop_reg[l]);
            wire lane_busy = !lane_quiet || (!lane_drop_reg[l] && !lane_empty);

            // The bank the lane is not on is idle only with the window clear,
            // because the next frame empties it.
            for (k = 0; k < 2; k = k + 1) begin : g_idle
                assign lane_bank_idle[2*l+k] = (walk_count_reg[k] == {COUNT_W{1'b0}}) &&
                    (lane_clear || lane_bank_reg[l] == k);
            end

            // lg_index stops counting slots once the bag has ended early
            assign win_retire[l] = retire && !lane_drop_reg[l];
            assign lane_stop[l]  = lane_stop_reg[l];

            genvar q;
            for (q = 0; q < `LG_NUM_QUEUES; q = q + 1) begin : g_queue
                assign lane_queue_busy[l][q] = lane_busy && lane_job_reg[l][JOB_W-1:1] == q;
            end
        end
    endgenerate

    // Queue occupancy
    reg [`LG_NUM_QUEUES-1:0] queue_busy;

    always @(*) begin
        queue_busy = {`LG_NUM_QUEUES{1'b0}};
        for (i = 0; i < `LG_NUM_LANES; i = i + 1) begin
            queue_busy = queue_busy | lane_queue_busy[i];
        end
    end

    assign assemble_q_busy = queue_busy;
    assign lane_abort      = lane_abort_reg;

    // Selected item
    wire [WIN_W-1:0] pick_slot = cand_slot_reg[lane_pick];
    wire [WIN_W-1:0] pick_distance = pick_slot - lane_head_reg[lane_pick];

    wire [`LG_POS_W-1:0] lane_pos = (cand_kind_reg[lane_pick] == KIND_ERROR)
        ? {{(`LG_POS_W - `LG_BAGLEN_W) {1'b0}},
           lane_ordinal_reg[lane_pick] + {{(`LG_BAGLEN_W - WIN_W) {1'b0}}, pick_distance}}
        : lane_end_pos_reg[lane_pick];

    assign sel_valid = sel_fire || update_pick;
    assign sel_update = update_pick;
    assign sel_uslot = head_uslot;
    assign sel_kind = update_pick ? (head_error ? KIND_ERROR : KIND_ROW) : cand_kind_reg[lane_pick];
    assign sel_lane = update_pick ? {`LG_LANE_W{1'b0}} : lane_pick;
    assign sel_slot = pick_slot;
    assign sel_job = update_pick ? head_job : lane_job_reg[lane_pick];
    assign sel_fmt = update_pick ? upd_fmt_reg[head_uslot] : lane_fmt_reg[lane_pick];
    assign sel_dim = update_pick ? upd_dim_reg[head_uslot] : lane_dim_reg[lane_pick];
    assign sel_first = update_pick || lane_first_reg[lane_pick];
    assign sel_has_entry = update_pick || cand_pending_reg[lane_pick];
    assign sel_count = update_pick ? {`LG_BAGLEN_W{1'b0}} : lane_end_count_reg[lane_pick];
    assign sel_cause = (update_pick || cand_kind_reg[lane_pick] == KIND_ERROR) ? `LG_EC_ROW_READ :
        lane_end_cause_reg[lane_pick];
    assign sel_resp = update_pick ? head_resp : lane_end_resp_reg[lane_pick];
    assign sel_pos = update_pick ? {`LG_POS_W{1'b0}} : lane_pos;

    /* verilator lint_off UNUSEDSIGNAL */
    // The FIFO level is for checkers, and the lane grant is used by its index.
    // Framing needs no base or stride, an update lookup no order flag.
    wire unused_window = (^update_count) ^ (^lane_grant) ^ wk_waiter[WIN_W] ^
        (^frm_ctx[`LG_XA_TBL_DIM-1:0]) ^ ul_ctx[`LG_XA_RELAXED];
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
