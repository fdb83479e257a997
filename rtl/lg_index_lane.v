`include "lg_defines.vh"

// One bag lane. It walks the bag's indices and weights through two 256-byte
// blocks per stream, asks for the next block while it reads the current one,
// and offers one item at a time to the issue pipeline: a row to look up or
// the end-of-bag marker. The lane is framed again only after its bag has
// ended, its record has been taken, no read is out and the waiter bank it
// moves to has no waiters left.
module lg_index_lane #(
    parameter LANE       = 0,
    parameter NUM_BLOCKS = 32,
    parameter BLK_W      = 5
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    frame,
    input  wire [ `LG_QUEUE_W-1:0] frame_queue,
    input  wire                    frame_idx64,
    input  wire                    frame_wsum,
    input  wire [  `LG_ADDR_W-1:0] frame_ia,
    input  wire [  `LG_ADDR_W-1:0] frame_wa,
    input  wire [            11:0] frame_irl,
    input  wire [             1:0] frame_ilb,
    input  wire [            11:0] frame_wrl,
    input  wire [             1:0] frame_wlb,
    input  wire [`LG_BAGLEN_W-1:0] frame_count,
    input  wire [    `LG_EC_W-1:0] frame_cause,
    input  wire [             1:0] frame_resp,
    input  wire [       BLK_W-1:0] frame_iblk,
    input  wire [       BLK_W-1:0] frame_wblk,
    output wire                    busy,
    output wire                    bank,
    output wire [ `LG_QUEUE_W-1:0] queue,
    output wire [     2*BLK_W-1:0] iptr,
    output wire [     2*BLK_W-1:0] wptr,
    input  wire [  NUM_BLOCKS-1:0] iblk_empty,
    input  wire [  NUM_BLOCKS-1:0] iblk_full,
    input  wire [NUM_BLOCKS*4-1:0] iblk_err,
    input  wire [NUM_BLOCKS*8-1:0] iblk_eresp,
    input  wire [  NUM_BLOCKS-1:0] wblk_empty,
    input  wire [  NUM_BLOCKS-1:0] wblk_full,
    input  wire [NUM_BLOCKS*4-1:0] wblk_err,
    input  wire [NUM_BLOCKS*8-1:0] wblk_eresp,
    output wire                    pick_req,
    input  wire                    pick,
    output wire                    pick_end,
    output wire [    `LG_EC_W-1:0] pick_cause,
    output wire [             1:0] pick_resp,
    output wire [            15:0] pick_pos,
    output wire [       BLK_W+1:0] pick_iaddr,
    output wire [       BLK_W+1:0] pick_waddr,
    output wire [             3:0] pick_ioff,
    output wire [             3:0] pick_woff,
    output wire                    release_ivalid,
    output wire [       BLK_W-1:0] release_iblk,
    output wire                    release_wvalid,
    output wire [       BLK_W-1:0] release_wblk,
    output wire                    req_valid,
    output wire [  `LG_ADDR_W-7:0] req_beat,
    output wire [             1:0] req_len,
    output wire                    req_wgt,
    output wire [       BLK_W-1:0] req_blk,
    input  wire                    halt,
    input  wire                    kill,
    input  wire                    emit,
    input  wire                    emit_end,
    input  wire [             1:0] drop,
    input  wire                    retire,
    input  wire                    return_idle,
    input  wire                    lane_free
);

    localparam BEAT_W = `LG_ADDR_W - 6;
    localparam integer HOME = 2 * LANE + NUM_BLOCKS / 2;
    localparam [BLK_W-1:0] HOME0 = HOME[BLK_W-1:0];
    localparam [BLK_W-1:0] HOME1 = HOME0 + 1'b1;

    reg                    busy_reg;
    reg                    bank_reg;
    reg [ `LG_QUEUE_W-1:0] queue_reg;
    reg                    idx64_reg;
    reg                    wsum_reg;
    reg [  `LG_ADDR_W-1:0] ia_reg;
    reg [  `LG_ADDR_W-1:0] wa_reg;
    reg [            11:0] irl_reg;
    reg [             1:0] ilb_reg;
    reg [            11:0] wrl_reg;
    reg [             1:0] wlb_reg;
    reg [`LG_BAGLEN_W-1:0] left_reg;
    reg [            15:0] pos_reg;
    reg [    `LG_EC_W-1:0] cause_reg;
    reg [             1:0] resp_reg;
    reg                    done_reg;
    reg                    ended_reg;
    reg                    stopped_reg;
    reg                    freed_reg;
    reg [             2:0] inflight_reg;
    reg [             6:0] open_reg;
    reg [       BLK_W-1:0] iptr_reg     [0:1];
    reg [       BLK_W-1:0] wptr_reg     [0:1];

    assign busy  = busy_reg;
    assign bank  = bank_reg;
    assign queue = queue_reg;
    assign iptr  = {iptr_reg[1], iptr_reg[0]};
    assign wptr  = {wptr_reg[1], wptr_reg[0]};

    // Current blocks
    wire             islot = ia_reg[8];
    wire             wslot = wa_reg[8];
    wire [BLK_W-1:0] icur = iptr_reg[islot];
    wire [BLK_W-1:0] inext = iptr_reg[!islot];
    wire [BLK_W-1:0] wcur = wptr_reg[wslot];
    wire [BLK_W-1:0] wnext = wptr_reg[!wslot];
    wire [      3:0] icur_err = iblk_err[icur*4+:4];
    wire [      7:0] icur_eresp = iblk_eresp[icur*8+:8];
    wire [      3:0] wcur_err = wblk_err[wcur*4+:4];
    wire [      7:0] wcur_eresp = wblk_eresp[wcur*8+:8];
    wire             ibeat_err = icur_err[ia_reg[7:6]];
    wire             wbeat_err = wsum_reg && wcur_err[wa_reg[7:6]];
    wire [      1:0] ibeat_resp = icur_eresp[ia_reg[7:6]*2+:2];
    wire [      1:0] wbeat_resp = wcur_eresp[wa_reg[7:6]*2+:2];

    // Item offered to the issue pipeline
    wire             active = busy_reg && !done_reg && !ended_reg && !stopped_reg && !halt && !kill;
    wire             room = ({3'd0, open_reg} + {7'd0, inflight_reg}) < 10'd64;
    wire             data_ready = iblk_full[icur] && (!wsum_reg || wblk_full[wcur]);
    wire             bag_left = (left_reg != {`LG_BAGLEN_W{1'b0}});
    wire             item_end = (cause_reg != `LG_EC_NONE) || !bag_left || ibeat_err || wbeat_err;

    assign pick_req = active && room && ((cause_reg != `LG_EC_NONE) || !bag_left || data_ready);
    assign pick_end = item_end;
    assign pick_cause = (cause_reg != `LG_EC_NONE) ? cause_reg : !bag_left ? `LG_EC_NONE : `LG_EC_INDEX_READ;
    assign pick_resp  = (cause_reg != `LG_EC_NONE) ? resp_reg : !bag_left ? 2'd0 : ibeat_err ? ibeat_resp : wbeat_resp;
    assign pick_pos = pos_reg;
    assign pick_iaddr = {icur, ia_reg[7:6]};
    assign pick_waddr = {wcur, wa_reg[7:6]};
    assign pick_ioff = ia_reg[5:2];
    assign pick_woff = wa_reg[5:2];

    // Step to the next index. A block is handed back in the cycle its last word
    // is read. Its refill leaves a cycle later at the earliest, so that read
    // still sees the old data.
    wire       take_row = pick && !item_end;
    wire [8:0] ia_step = {1'b0, ia_reg[7:0]} + (idx64_reg ? 9'd8 : 9'd4);
    wire [8:0] wa_step = {1'b0, wa_reg[7:0]} + 9'd4;
    wire       icross = ia_step[8];
    wire       wcross = wsum_reg && wa_step[8];

    assign release_ivalid = take_row && icross;
    assign release_iblk   = icur;
    assign release_wvalid = take_row && wcross;
    assign release_wblk   = wcur;

    // Block refill
    wire fetch_ok = busy_reg && !done_reg && !ended_reg && !stopped_reg && !halt &&
        (cause_reg == `LG_EC_NONE) && bag_left;
    wire want_icur = fetch_ok && iblk_empty[icur];
    wire want_inext = fetch_ok && (irl_reg != 12'd0) && iblk_empty[inext];
    wire want_wcur = fetch_ok && wsum_reg && wblk_empty[wcur];
    wire want_wnext = fetch_ok && wsum_reg && (wrl_reg != 12'd0) && wblk_empty[wnext];
    wire [BEAT_W-3:0] iregion_next = ia_reg[`LG_ADDR_W-1:8] + 1'b1;
    wire [BEAT_W-3:0] wregion_next = wa_reg[`LG_ADDR_W-1:8] + 1'b1;
    wire [1:0] icur_last = (irl_reg == 12'd0) ? ilb_reg : 2'd3;
    wire [1:0] inext_last = (irl_reg == 12'd1) ? ilb_reg : 2'd3;
    wire [1:0] wcur_last = (wrl_reg == 12'd0) ? wlb_reg : 2'd3;
    wire [1:0] wnext_last = (wrl_reg == 12'd1) ? wlb_reg : 2'd3;

    assign req_valid = want_icur || want_inext || want_wcur || want_wnext;
    assign req_wgt = !want_icur && !want_inext;
    assign req_beat = want_icur ? ia_reg[`LG_ADDR_W-1:6] :
        want_inext ? {iregion_next, 2'd0} :
        want_wcur ? wa_reg[`LG_ADDR_W-1:6] : {wregion_next, 2'd0};
    assign req_len = want_icur ? (icur_last - ia_reg[7:6]) :
        want_inext ? inext_last :
        want_wcur ? (wcur_last - wa_reg[7:6]) : wnext_last;
    assign req_blk = want_icur ? icur : want_inext ? inext : want_wcur ? wcur : wnext;

    // Pending reads of the lane
    wire pending = !(iblk_empty[iptr_reg[0]] || iblk_full[iptr_reg[0]]) ||
        !(iblk_empty[iptr_reg[1]] || iblk_full[iptr_reg[1]]) ||
        !(wblk_empty[wptr_reg[0]] || wblk_full[wptr_reg[0]]) ||
        !(wblk_empty[wptr_reg[1]] || wblk_full[wptr_reg[1]]);

    // Waiters of the bank we leave may still be linked in shared entries. They
    // are dropped when walked, so only the bank we return to must be empty.
    wire release_lane = busy_reg && (ended_reg || stopped_reg) && freed_reg && return_idle &&
        (inflight_reg == 3'd0) && !pending;

    // Window and pipeline counts
    wire [2:0] inflight_next = inflight_reg + {2'd0, pick} - {2'd0, emit} - {1'b0, drop};
    wire [6:0] open_next = open_reg + {6'd0, emit} - {6'd0, retire};

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg     <= 1'b0;
            bank_reg     <= 1'b0;
            done_reg     <= 1'b0;
            ended_reg    <= 1'b0;
            stopped_reg  <= 1'b0;
            freed_reg    <= 1'b0;
            inflight_reg <= 3'd0;
            open_reg     <= 7'd0;
            iptr_reg[0]  <= HOME0;
            iptr_reg[1]  <= HOME1;
            wptr_reg[0]  <= HOME0;
            wptr_reg[1]  <= HOME1;
        end else if (frame) begin
            busy_reg              <= 1'b1;
            bank_reg              <= !bank_reg;
            done_reg              <= 1'b0;
            ended_reg             <= 1'b0;
            stopped_reg           <= 1'b0;
            freed_reg             <= 1'b0;
            inflight_reg          <= 3'd0;
            open_reg              <= 7'd0;
            iptr_reg[frame_ia[8]] <= frame_iblk;
            wptr_reg[frame_wa[8]] <= frame_wblk;
        end else begin
            inflight_reg <= inflight_next;
            open_reg     <= open_next;
            if (pick && item_end) begin
                done_reg <= 1'b1;
            end
            if (emit_end) begin
                ended_reg <= 1'b1;
            end
            if (busy_reg && kill) begin
                stopped_reg <= 1'b1;
            end
            if (busy_reg && lane_free) begin
                freed_reg <= 1'b1;
            end
            if (release_lane) begin
                busy_reg <= 1'b0;
            end
        end
    end

    // Walk state
    always @(posedge clk) begin
        if (frame) begin
            queue_reg <= frame_queue;
            idx64_reg <= frame_idx64;
            wsum_reg  <= frame_wsum;
            ia_reg    <= frame_ia;
            wa_reg    <= frame_wa;
            irl_reg   <= frame_irl;
            ilb_reg   <= frame_ilb;
            wrl_reg   <= frame_wrl;
            wlb_reg   <= frame_wlb;
            left_reg  <= frame_count;
            pos_reg   <= 16'd0;
            cause_reg <= frame_cause;
            resp_reg  <= frame_resp;
        end else if (take_row) begin
            left_reg <= left_reg - 1'b1;
            pos_reg  <= pos_reg + 1'b1;
            ia_reg   <= {ia_reg[`LG_ADDR_W-1:8] + {{(BEAT_W - 3) {1'b0}}, icross}, ia_step[7:0]};
            if (icross && (irl_reg != 12'd0)) begin
                irl_reg <= irl_reg - 1'b1;
            end
            if (wsum_reg) begin
                wa_reg <= {wa_reg[`LG_ADDR_W-1:8] + {{(BEAT_W - 3) {1'b0}}, wcross}, wa_step[7:0]};
                if (wcross && (wrl_reg != 12'd0)) begin
                    wrl_reg <= wrl_reg - 1'b1;
                end
            end
        end
    end

endmodule
