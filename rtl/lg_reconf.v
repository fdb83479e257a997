`include "lg_defines.vh"

// Table reconfiguration, abort sequencing and the write-hazard table. One
// table command runs at a time: a define writes the pending slot and
// invalidates it in the tracker and the cache, an activate flips the live
// slot in one cycle, and an invalidate sweeps a row range. The old slot of an
// activation retires once its reference count reaches zero. Aborts are
// broadcast as a queue mask in the cycle after their request, so any number
// of them run together, and each queue's abort finishes on its own once no
// unit holds anything of that queue.
module lg_reconf (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     tbl_cmd_valid,
    input  wire [                     `LG_TC_W-1:0] tbl_cmd_op,
    input  wire [                  `LG_TABLE_W-1:0] tbl_cmd_table,
    input  wire [                     `LG_TD_W-1:0] tbl_cmd_desc,
    input  wire [                    `LG_ROW_W-1:0] tbl_cmd_first,
    input  wire [                   `LG_ROWS_W-1:0] tbl_cmd_count,
    output wire                                     tbl_cmd_done,
    output wire [                     `LG_TR_W-1:0] tbl_cmd_result,
    input  wire [               `LG_NUM_TABLES-1:0] tbl_live,
    input  wire [             2*`LG_NUM_TABLES-1:0] tbl_defined,
    input  wire [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    input  wire [   2*`LG_NUM_TABLES*`LG_GEN_W-1:0] tbl_gens,
    output wire [               `LG_NUM_TABLES-1:0] tbl_retiring,
    output wire                                     tbl_wr_valid,
    output wire [                  `LG_TABLE_W-1:0] tbl_wr_table,
    output wire                                     tbl_wr_slot,
    output wire [                     `LG_TD_W-1:0] tbl_wr_desc,
    output wire                                     tbl_flip_valid,
    output wire [                  `LG_TABLE_W-1:0] tbl_flip_table,
    output wire                                     retire_valid,
    output wire [                  `LG_TABLE_W-1:0] retire_table,
    input  wire                                     abort_req_valid,
    input  wire [                  `LG_QUEUE_W-1:0] abort_req_queue,
    output wire                                     abort_done_valid,
    output wire [                  `LG_QUEUE_W-1:0] abort_done_queue,
    output wire                                     abort_valid,
    output wire [               `LG_NUM_QUEUES-1:0] abort_mask,
    output wire [               `LG_NUM_QUEUES-1:0] abort_active,
    input  wire [               `LG_NUM_QUEUES-1:0] queue_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] track_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] fetch_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] index_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] assemble_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] reduce_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] output_q_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] update_q_busy,
    output wire                                     inv_valid,
    output wire [                  `LG_TABLE_W-1:0] inv_table,
    output wire [                              1:0] inv_slot_mask,
    output wire                                     cinv_valid,
    input  wire                                     cinv_ready,
    output wire [                  `LG_TABLE_W-1:0] cinv_table,
    output wire [                              1:0] cinv_slot_mask,
    output wire [                    `LG_ROW_W-1:0] cinv_first,
    output wire [                   `LG_ROWS_W-1:0] cinv_count,
    input  wire                                     cinv_done,
    output wire [               `LG_NUM_USLOTS-1:0] haz_valid,
    output wire [     `LG_NUM_USLOTS*`LG_KEY_W-1:0] haz_key,
    input  wire                                     haz_take_valid,
    input  wire [                  `LG_USLOT_W-1:0] haz_take_slot,
    input  wire [                    `LG_KEY_W-1:0] haz_take_key,
    input  wire [               `LG_NUM_USLOTS-1:0] haz_write_ok,
    input  wire                                     haz_release_valid,
    input  wire [                  `LG_USLOT_W-1:0] haz_release_slot
);

    localparam NT = `LG_NUM_TABLES;
    localparam NQ = `LG_NUM_QUEUES;

    localparam [2:0] CMD_IDLE = 3'd0;
    localparam [2:0] CMD_CHECK = 3'd1;
    localparam [2:0] CMD_FLIP = 3'd2;
    localparam [2:0] CMD_SETTLE = 3'd3;
    localparam [2:0] CMD_CINV = 3'd4;
    localparam [2:0] CMD_CWAIT = 3'd5;

    // Command state
    reg [2:0] cmd_state_reg;
    reg [2:0] cmd_state_next;
    reg [`LG_TC_W-1:0] cmd_op_reg;
    reg [`LG_TABLE_W-1:0] cmd_table_reg;
    reg [`LG_TD_W-1:0] cmd_desc_reg;
    reg [`LG_ROW_W-1:0] cmd_first_reg;
    reg [`LG_ROWS_W-1:0] cmd_count_reg;
    reg done_reg;
    reg done_next;
    reg [`LG_TR_W-1:0] result_reg;
    reg [`LG_TR_W-1:0] result_next;
    reg wr_valid_reg;
    reg wr_valid_next;
    reg wr_slot_reg;
    reg flip_valid_reg;
    reg flip_valid_next;
    reg inv_valid_reg;
    reg [1:0] inv_mask_reg;
    reg cinv_valid_reg;
    reg inv_valid_next;
    reg [1:0] cinv_mask_next;
    reg [1:0] cinv_mask_reg;
    reg [`LG_ROW_W-1:0] cinv_first_reg;
    reg [`LG_ROWS_W-1:0] cinv_count_reg;
    reg [NT-1:0] retiring_reg;
    reg retire_valid_reg;
    reg [`LG_TABLE_W-1:0] retire_table_reg;

    // Abort state, one bit per queue
    reg [NQ-1:0] abort_pending_reg;
    reg abort_valid_reg;
    reg [NQ-1:0] abort_mask_reg;
    reg [NQ-1:0] abort_active_reg;
    reg [NQ-1:0] abort_settle_reg;
    reg [NQ-1:0] abort_wait_reg;
    reg abort_done_reg;
    reg [`LG_QUEUE_W-1:0] abort_done_queue_reg;

    // Hazard table
    reg [`LG_NUM_USLOTS-1:0] haz_valid_reg;
    reg [`LG_KEY_W-1:0] haz_key_reg[0:`LG_NUM_USLOTS-1];

    integer i;
    integer j;

    // Latched command fields
    wire [1:0] desc_base_low = cmd_desc_reg[`LG_TD_BASE+:2];
    wire [`LG_ROWS_W-1:0] desc_rows = cmd_desc_reg[`LG_TD_ROWS+:`LG_ROWS_W];
    wire [`LG_DIM_W-1:0] desc_dim = cmd_desc_reg[`LG_TD_DIM+:`LG_DIM_W];
    wire [`LG_FMT_W-1:0] desc_fmt = cmd_desc_reg[`LG_TD_FMT+:`LG_FMT_W];
    wire [`LG_ROW_W-1:0] desc_stride = cmd_desc_reg[`LG_TD_STRIDE+:`LG_ROW_W];
    wire [`LG_GEN_W-1:0] desc_gen = cmd_desc_reg[`LG_TD_GEN+:`LG_GEN_W];

    // Slot state of the command's table
    wire cmd_live = tbl_live[cmd_table_reg];
    wire [`LG_TABLE_W:0] pending_index = {cmd_table_reg, !cmd_live};
    wire [`LG_TABLE_W:0] live_index = {cmd_table_reg, cmd_live};
    wire pending_defined = tbl_defined[pending_index];
    wire live_defined = tbl_defined[live_index];
    wire [`LG_REFCNT_W-1:0] pending_count = tbl_refcnt[pending_index*`LG_REFCNT_W+:`LG_REFCNT_W];
    wire [`LG_GEN_W-1:0] pending_gen = tbl_gens[pending_index*`LG_GEN_W+:`LG_GEN_W];
    wire pending_retiring = retiring_reg[cmd_table_reg];

    // Define field checks
    reg [12:0] row_bytes;
    reg [1:0] align_mask;
    always @(*) begin
        case (desc_fmt)
            `LG_FMT_FP32: begin
                row_bytes  = {desc_dim, 2'b00};
                align_mask = 2'b11;
            end
            `LG_FMT_BF16, `LG_FMT_FP16: begin
                row_bytes  = {1'b0, desc_dim, 1'b0};
                align_mask = 2'b01;
            end
            `LG_FMT_INT8: begin
                row_bytes  = {2'b00, desc_dim} + 13'd8;
                align_mask = 2'b11;
            end
            `LG_FMT_INT4: begin
                row_bytes  = {3'b000, desc_dim[`LG_DIM_W-1:1]} + 13'd8;
                align_mask = 2'b11;
            end
            default: begin
                row_bytes  = {2'b00, desc_dim};
                align_mask = 2'b00;
            end
        endcase
    end

    wire rows_ok = (desc_rows != {`LG_ROWS_W{1'b0}}) &&
        (!desc_rows[`LG_ROWS_W-1] || (desc_rows[`LG_ROWS_W-2:0] == {(`LG_ROWS_W - 1) {1'b0}}));
    wire dim_ok = (desc_dim[1:0] == 2'b00) && (desc_dim >= 11'd4) && (desc_dim <= 11'd1024);
    wire fmt_ok = (desc_fmt <= `LG_FMT_INT4);
    wire stride_ok = (desc_stride >= {19'd0, row_bytes});
    wire align_ok = ((desc_base_low & align_mask) == 2'b00) &&
        ((desc_stride[1:0] & align_mask) == 2'b00);
    wire define_ok = rows_ok && dim_ok && fmt_ok && stride_ok && align_ok;

    // Command sequencer
    always @(*) begin
        cmd_state_next  = cmd_state_reg;
        done_next       = 1'b0;
        result_next     = `LG_TR_OK;
        wr_valid_next   = 1'b0;
        flip_valid_next = 1'b0;
        inv_valid_next  = 1'b0;
        cinv_mask_next  = 2'b11;
        case (cmd_state_reg)
            CMD_IDLE: begin
                if (tbl_cmd_valid) begin
                    cmd_state_next = CMD_CHECK;
                end
            end
            CMD_CHECK: begin
                case (cmd_op_reg)
                    `LG_TC_DEFINE: begin
                        if (!define_ok) begin
                            done_next      = 1'b1;
                            result_next    = `LG_TR_INVALID;
                            cmd_state_next = CMD_IDLE;
                        end else if (pending_count != {`LG_REFCNT_W{1'b0}}) begin
                            done_next      = 1'b1;
                            result_next    = `LG_TR_BUSY;
                            cmd_state_next = CMD_IDLE;
                        end else if (!pending_retiring) begin
                            // A retiring slot with no references is reported
                            // retired first and then redefined.
                            wr_valid_next  = 1'b1;
                            inv_valid_next = 1'b1;
                            cinv_mask_next = cmd_live ? 2'b01 : 2'b10;
                            cmd_state_next = CMD_CINV;
                        end
                    end
                    `LG_TC_ACTIVATE: begin
                        if (!pending_defined || (pending_gen != desc_gen)) begin
                            done_next      = 1'b1;
                            result_next    = `LG_TR_NOT_DEFINED;
                            cmd_state_next = CMD_IDLE;
                        end else begin
                            flip_valid_next = 1'b1;
                            cmd_state_next  = CMD_FLIP;
                        end
                    end
                    `LG_TC_INVALIDATE: begin
                        if (cmd_count_reg == {`LG_ROWS_W{1'b0}}) begin
                            done_next      = 1'b1;
                            cmd_state_next = CMD_IDLE;
                        end else begin
                            inv_valid_next = 1'b1;
                            cmd_state_next = CMD_CINV;
                        end
                    end
                    default: begin
                        done_next      = 1'b1;
                        cmd_state_next = CMD_IDLE;
                    end
                endcase
            end
            CMD_FLIP: begin
                cmd_state_next = CMD_SETTLE;
            end
            CMD_SETTLE: begin
                // Hold the result until an old slot with no references has
                // been reported retired, so the host sees both together.
                if (!(pending_retiring && (pending_count == {`LG_REFCNT_W{1'b0}}))) begin
                    done_next      = 1'b1;
                    cmd_state_next = CMD_IDLE;
                end
            end
            CMD_CINV: begin
                if (cinv_ready) begin
                    if (cinv_done) begin
                        done_next      = 1'b1;
                        cmd_state_next = CMD_IDLE;
                    end else begin
                        cmd_state_next = CMD_CWAIT;
                    end
                end
            end
            CMD_CWAIT: begin
                if (cinv_done) begin
                    done_next      = 1'b1;
                    cmd_state_next = CMD_IDLE;
                end
            end
            default: begin
                cmd_state_next = CMD_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            cmd_state_reg  <= CMD_IDLE;
            cmd_op_reg     <= `LG_TC_NONE;
            cmd_table_reg  <= {`LG_TABLE_W{1'b0}};
            done_reg       <= 1'b0;
            result_reg     <= `LG_TR_OK;
            wr_valid_reg   <= 1'b0;
            wr_slot_reg    <= 1'b0;
            flip_valid_reg <= 1'b0;
            inv_valid_reg  <= 1'b0;
            inv_mask_reg   <= 2'b00;
            cinv_valid_reg <= 1'b0;
            cinv_mask_reg  <= 2'b00;
            cinv_first_reg <= {`LG_ROW_W{1'b0}};
            cinv_count_reg <= {`LG_ROWS_W{1'b0}};
        end else begin
            cmd_state_reg  <= cmd_state_next;
            done_reg       <= done_next;
            result_reg     <= result_next;
            wr_valid_reg   <= wr_valid_next;
            flip_valid_reg <= flip_valid_next;
            inv_valid_reg  <= inv_valid_next;
            if (cmd_state_reg == CMD_IDLE && tbl_cmd_valid) begin
                cmd_op_reg    <= tbl_cmd_op;
                cmd_table_reg <= tbl_cmd_table;
            end
            if (wr_valid_next) begin
                wr_slot_reg <= !cmd_live;
            end
            if (inv_valid_next) begin
                inv_mask_reg <= cinv_mask_next;
                cinv_valid_reg <= 1'b1;
                cinv_mask_reg <= cinv_mask_next;
                cinv_first_reg <= wr_valid_next ? {`LG_ROW_W{1'b0}} : cmd_first_reg;
                cinv_count_reg <= wr_valid_next ? {1'b1, {(`LG_ROWS_W - 1) {1'b0}}} : cmd_count_reg;
            end else if (cinv_ready) begin
                cinv_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (cmd_state_reg == CMD_IDLE && tbl_cmd_valid) begin
            cmd_desc_reg  <= tbl_cmd_desc;
            cmd_first_reg <= tbl_cmd_first;
            cmd_count_reg <= tbl_cmd_count;
        end
    end

    assign tbl_cmd_done   = done_reg;
    assign tbl_cmd_result = result_reg;
    assign tbl_wr_valid   = wr_valid_reg;
    assign tbl_wr_table   = cmd_table_reg;
    assign tbl_wr_slot    = wr_slot_reg;
    assign tbl_wr_desc    = cmd_desc_reg;
    assign tbl_flip_valid = flip_valid_reg;
    assign tbl_flip_table = cmd_table_reg;
    assign inv_valid      = inv_valid_reg;
    assign inv_table      = cmd_table_reg;
    assign inv_slot_mask  = inv_mask_reg;
    assign cinv_valid     = cinv_valid_reg;
    assign cinv_table     = cmd_table_reg;
    assign cinv_slot_mask = cinv_mask_reg;
    assign cinv_first     = cinv_first_reg;
    assign cinv_count     = cinv_count_reg;

    // Retirement scan
    // An activation in progress keeps its own table out of the scan, so a
    // slot that is being made live again is never reported retired.
    wire activating = (cmd_op_reg == `LG_TC_ACTIVATE) &&
        ((cmd_state_reg == CMD_CHECK) || (cmd_state_reg == CMD_FLIP));
    wire [   NT-1:0] scan_block = activating ? ({{(NT - 1) {1'b0}}, 1'b1} << cmd_table_reg) :
        {NT{1'b0}};
    wire [NT-1:0] old_unused;

    genvar t;
    generate
        for (t = 0; t < NT; t = t + 1) begin : g_old
            wire old_slot = !tbl_live[t];
            assign old_unused[t] =
                (tbl_refcnt[(2*t+old_slot)*`LG_REFCNT_W+:`LG_REFCNT_W] == {`LG_REFCNT_W{1'b0}});
        end
    endgenerate

    wire [         NT-1:0] retire_ready = retiring_reg & old_unused & ~scan_block;

    reg                    retire_fire;
    reg  [`LG_TABLE_W-1:0] retire_pick;
    always @(*) begin
        retire_fire = 1'b0;
        retire_pick = {`LG_TABLE_W{1'b0}};
        for (i = NT - 1; i >= 0; i = i - 1) begin
            if (retire_ready[i]) begin
                retire_fire = 1'b1;
                retire_pick = i[`LG_TABLE_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            retiring_reg     <= {NT{1'b0}};
            retire_valid_reg <= 1'b0;
            retire_table_reg <= {`LG_TABLE_W{1'b0}};
        end else begin
            retire_valid_reg <= retire_fire;
            if (retire_fire) begin
                retire_table_reg          <= retire_pick;
                retiring_reg[retire_pick] <= 1'b0;
            end
            // The live bit flips at this same edge, so the slot that is live
            // now becomes the old slot.
            if (flip_valid_reg) begin
                retiring_reg[cmd_table_reg] <= live_defined;
            end
        end
    end

    assign tbl_retiring = retiring_reg;
    assign retire_valid = retire_valid_reg;
    assign retire_table = retire_table_reg;

    // Abort sequencer
    wire [NQ-1:0] queue_busy = queue_q_busy | track_q_busy | fetch_q_busy | index_q_busy |
        assemble_q_busy | reduce_q_busy | output_q_busy | update_q_busy;

    // Busy flags are sampled from the second cycle after the broadcast, so
    // a unit may register its flag once. Finished aborts are reported one
    // per cycle, lowest queue first.
    wire [NQ-1:0] abort_finished = abort_wait_reg & ~queue_busy;

    reg [`LG_QUEUE_W-1:0] abort_pick;
    always @(*) begin
        abort_pick = {`LG_QUEUE_W{1'b0}};
        for (j = NQ - 1; j >= 0; j = j - 1) begin
            if (abort_finished[j]) begin
                abort_pick = j[`LG_QUEUE_W-1:0];
            end
        end
    end

    wire [NQ-1:0] abort_set =
        abort_req_valid ? ({{(NQ - 1) {1'b0}}, 1'b1} << abort_req_queue) : {NQ{1'b0}};
    wire [NQ-1:0] abort_sent = abort_valid_reg ? abort_mask_reg : {NQ{1'b0}};
    wire [NQ-1:0] abort_clear =
        (|abort_finished) ? ({{(NQ - 1) {1'b0}}, 1'b1} << abort_pick) : {NQ{1'b0}};

    always @(posedge clk) begin
        if (!rst_n) begin
            abort_pending_reg    <= {NQ{1'b0}};
            abort_valid_reg      <= 1'b0;
            abort_mask_reg       <= {NQ{1'b0}};
            abort_active_reg     <= {NQ{1'b0}};
            abort_settle_reg     <= {NQ{1'b0}};
            abort_wait_reg       <= {NQ{1'b0}};
            abort_done_reg       <= 1'b0;
            abort_done_queue_reg <= {`LG_QUEUE_W{1'b0}};
        end else begin
            abort_pending_reg    <= abort_set;
            abort_valid_reg      <= |abort_pending_reg;
            abort_mask_reg       <= abort_pending_reg;
            abort_active_reg     <= (abort_active_reg | abort_pending_reg) & ~abort_clear;
            abort_settle_reg     <= abort_sent;
            abort_wait_reg       <= (abort_wait_reg | abort_settle_reg) & ~abort_clear;
            abort_done_reg       <= |abort_finished;
            abort_done_queue_reg <= abort_pick;
        end
    end

    assign abort_valid      = abort_valid_reg;
    assign abort_mask       = abort_mask_reg;
    assign abort_active     = abort_active_reg;
    assign abort_done_valid = abort_done_reg;
    assign abort_done_queue = abort_done_queue_reg;

    // Write-hazard table
    always @(posedge clk) begin
        if (!rst_n) begin
            haz_valid_reg <= {`LG_NUM_USLOTS{1'b0}};
        end else begin
            if (haz_release_valid) begin
                haz_valid_reg[haz_release_slot] <= 1'b0;
            end
            if (haz_take_valid) begin
                haz_valid_reg[haz_take_slot] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (haz_take_valid) begin
            haz_key_reg[haz_take_slot] <= haz_take_key;
        end
    end

    assign haz_valid = haz_valid_reg;

    genvar u;
    generate
        for (u = 0; u < `LG_NUM_USLOTS; u = u + 1) begin : g_haz
            assign haz_key[u*`LG_KEY_W+:`LG_KEY_W] = haz_key_reg[u];
        end
    endgenerate

    // The watermark goes from lg_track to lg_update directly
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_write_ok = ^haz_write_ok;
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
