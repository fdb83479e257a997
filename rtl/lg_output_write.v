`include "lg_defines.vh"

// Write port of lg_output. A result or update burst is collected into a beat
// buffer, one source at a time, and leaves as sub-bursts of at most 16 beats.
// A sub-burst's AW is sent only once all of its beats are in the buffer, so a
// slow source never holds the port. Error and completion records bypass the
// buffer and go ahead of the next sub-burst, and no sub-burst starts while
// abort_hold is high. The B responses of a burst's sub-bursts are merged into
// one, with the first failure, before they reach lg_output_resp.
module lg_output_write (
    input  wire                   clk,
    input  wire                   rst_n,
    output wire                   m_axi_wr_awvalid,
    input  wire                   m_axi_wr_awready,
    output wire [`LG_WR_ID_W-1:0] m_axi_wr_awid,
    output wire [ `LG_ADDR_W-1:0] m_axi_wr_awaddr,
    output wire [            7:0] m_axi_wr_awlen,
    output wire [            2:0] m_axi_wr_awsize,
    output wire [            1:0] m_axi_wr_awburst,
    output wire [            3:0] m_axi_wr_awcache,
    output wire [            2:0] m_axi_wr_awprot,
    output wire                   m_axi_wr_wvalid,
    input  wire                   m_axi_wr_wready,
    output wire [ `LG_DATA_W-1:0] m_axi_wr_wdata,
    output wire [ `LG_STRB_W-1:0] m_axi_wr_wstrb,
    output wire                   m_axi_wr_wlast,
    input  wire                   m_axi_wr_bvalid,
    output wire                   m_axi_wr_bready,
    input  wire [`LG_WR_ID_W-1:0] m_axi_wr_bid,
    input  wire [            1:0] m_axi_wr_bresp,
    output wire                   b_valid,
    input  wire                   b_ready,
    output wire [`LG_WR_ID_W-1:0] b_id,
    output wire [            1:0] b_resp,
    input  wire                   abort_hold,
    input  wire                   result_request,
    output wire                   result_grant,
    input  wire                   result_aw_valid,
    output wire                   result_aw_push,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bursts start on a beat. Their last flags end them, and the checker
    // compares the beat counts.
    input  wire [ `LG_ADDR_W-1:0] result_aw_addr,
    input  wire [            6:0] result_aw_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   result_w_valid,
    output wire                   result_w_ready,
    input  wire [ `LG_DATA_W-1:0] result_w_data,
    input  wire [ `LG_STRB_W-1:0] result_w_strb,
    input  wire                   result_w_last,
    input  wire                   result_done,
    input  wire                   record_request,
    output wire                   record_push,
    /* verilator lint_off UNUSEDSIGNAL */
    // Error records are 16-byte aligned and completion records 32-byte
    input  wire [ `LG_ADDR_W-1:0] record_addr,
    input  wire [ `LG_ADDR_W-1:0] cmp_addr,
    // Update bursts start on a beat, WSTRB marks their bytes
    input  wire [ `LG_ADDR_W-1:0] uw_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `LG_ER_W-1:0] record_data,
    input  wire                   cmp_request,
    output wire                   cmp_push,
    input  wire [   `LG_CR_W-1:0] cmp_data,
    input  wire                   uw_valid,
    output wire                   uw_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LG_BEATS_W-1:0] uw_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `LG_DATA_W-1:0] uw_data,
    input  wire [ `LG_STRB_W-1:0] uw_strb,
    input  wire                   uw_last
);

    localparam AW_W = `LG_WR_ID_W + `LG_ADDR_W + 8;
    localparam W_W = `LG_DATA_W + `LG_STRB_W + 1;
    localparam LINE_W = `LG_ADDR_W - 6;
    localparam SRC_W = `LG_WR_ID_W + LINE_W;
    localparam SUB_W = `LG_WR_ID_W + LINE_W + 4 + 1;
    localparam BEAT_W = `LG_DATA_W + `LG_STRB_W;
    localparam B_W = `LG_WR_ID_W + 2;
    localparam BUFFER_DEPTH = 16;
    localparam MERGE_DEPTH = 64;

    // Collector owners
    localparam OWN_RESULT = 1'b0;
    localparam OWN_UPDATE = 1'b1;

    // Port owners
    localparam [1:0] PORT_IDLE = 2'd0;
    localparam [1:0] PORT_RECORD = 2'd1;
    localparam [1:0] PORT_CMP = 2'd2;
    localparam [1:0] PORT_SUB = 2'd3;

    // Collector ownership
    reg        col_busy_reg;
    reg        col_owner_reg;
    reg        col_aw_done_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    // The index form of the grant is enough
    wire [1:0] col_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       col_grant_index;
    wire       col_grant_valid;
    wire       col_take = !col_busy_reg && col_grant_valid;
    wire       own_result = col_busy_reg && (col_owner_reg == OWN_RESULT);
    wire       own_update = col_busy_reg && (col_owner_reg == OWN_UPDATE);

    lg_rr_arb #(
        .N    (2),
        .IDX_W(1)
    ) u_col_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (col_busy_reg ? 2'd0 : {uw_valid, result_request}),
        .advance    (col_take),
        .grant      (col_grant),
        .grant_index(col_grant_index),
        .grant_valid(col_grant_valid)
    );

    assign result_grant = col_take && (col_grant_index == OWN_RESULT);

    // Source bursts: a result gives both of its AWs before its beats
    wire             src_in_ready;
    wire             src_valid;
    wire [SRC_W-1:0] src_head;
    wire             uw_aw_push = own_update && !col_aw_done_reg && src_in_ready;
    wire             src_pop;

    assign result_aw_push = own_result && result_aw_valid && src_in_ready;

    lg_fifo #(
        .WIDTH (SRC_W),
        .DEPTH (2),
        .ADDR_W(1)
    ) u_src_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(result_aw_push || uw_aw_push),
        .s_ready(src_in_ready),
        .s_data (own_update ? {`LG_WID_UPDATE, uw_addr[`LG_ADDR_W-1:6]} :
                              {`LG_WID_RESULT, result_aw_addr[`LG_ADDR_W-1:6]}),
        .m_valid(src_valid),
        .m_ready(src_pop),
        .m_data(src_head),
        /* verilator lint_off PINCONNECTEMPTY */
        .count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Beats into the buffer. Every 16th beat and the last beat of a source
    // burst close a sub-burst, whose descriptor then goes to the port side.
    reg [5:0] src_beat_reg;
    wire buf_in_ready;
    wire sub_in_ready;
    wire col_ready = src_valid && buf_in_ready && sub_in_ready;
    wire col_valid = own_result ? result_w_valid : (own_update && col_aw_done_reg && uw_valid);
    wire col_last = own_update ? uw_last : result_w_last;
    wire beat_push = col_valid && col_ready;
    wire sub_close = beat_push && (col_last || (src_beat_reg[3:0] == 4'hF));
    wire [`LG_WR_ID_W-1:0] src_id = src_head[SRC_W-1-:`LG_WR_ID_W];
    wire [LINE_W-1:0] src_line = src_head[LINE_W-1:0];
    wire [LINE_W-1:0] sub_line = {src_line[LINE_W-1:6], src_line[5:0] + {src_beat_reg[5:4], 4'd0}};

    assign src_pop        = beat_push && col_last;
    assign result_w_ready = own_result && col_ready;
    assign uw_ready       = own_update && col_aw_done_reg && uw_valid && col_ready;

    wire              buf_valid;
    wire              buf_pop;
    wire [BEAT_W-1:0] buf_head;

    lg_fifo #(
        .WIDTH (BEAT_W),
        .DEPTH (BUFFER_DEPTH),
        .ADDR_W(4)
    ) u_buffer (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(beat_push),
        .s_ready(buf_in_ready),
        .s_data (own_update ? {uw_data, uw_strb} : {result_w_data, result_w_strb}),
        .m_valid(buf_valid),
        .m_ready(buf_pop),
        .m_data (buf_head),
        /* verilator lint_off PINCONNECTEMPTY */
        .count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    wire             sub_valid;
    wire             sub_pop;
    wire [SUB_W-1:0] sub_head;

    lg_fifo #(
        .WIDTH (SUB_W),
        .DEPTH (4),
        .ADDR_W(2)
    ) u_sub_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(sub_close),
        .s_ready(sub_in_ready),
        .s_data ({src_id, sub_line, src_beat_reg[3:0], col_last}),
        .m_valid(sub_valid),
        .m_ready(sub_pop),
        .m_data (sub_head),
        /* verilator lint_off PINCONNECTEMPTY */
        .count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    wire [`LG_WR_ID_W-1:0] sub_id = sub_head[SUB_W-1-:`LG_WR_ID_W];
    wire [LINE_W-1:0] sub_addr = sub_head[5+:LINE_W];
    wire [3:0] sub_len = sub_head[4:1];
    wire sub_last = sub_head[0];

    // Collector release after the source's last beat
    wire col_release = (own_result && result_done) || (own_update && beat_push && uw_last);

    always @(posedge clk) begin
        if (!rst_n) begin
            col_busy_reg    <= 1'b0;
            col_owner_reg   <= OWN_RESULT;
            col_aw_done_reg <= 1'b0;
            src_beat_reg    <= 6'd0;
        end else begin
            if (col_take) begin
                col_busy_reg    <= 1'b1;
                col_owner_reg   <= col_grant_index;
                col_aw_done_reg <= 1'b0;
            end else if (col_release) begin
                col_busy_reg <= 1'b0;
            end
            if (uw_aw_push) begin
                col_aw_done_reg <= 1'b1;
            end
            if (beat_push) begin
                src_beat_reg <= col_last ? 6'd0 : src_beat_reg + 1'b1;
            end
        end
    end

    // B merge FIFOs, one entry per sub-burst in flight, marking the last
    // sub-burst of its source burst
    wire merge_result_ready;
    wire merge_update_ready;
    wire merge_result_valid;
    wire merge_update_valid;
    wire merge_result_last;
    wire merge_update_last;
    wire merge_result_pop;
    wire merge_update_pop;
    wire sub_aw_push;

    lg_fifo #(
        .WIDTH (1),
        .DEPTH (MERGE_DEPTH),
        .ADDR_W(6)
    ) u_merge_result (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(sub_aw_push && (sub_id == `LG_WID_RESULT)),
        .s_ready(merge_result_ready),
        .s_data (sub_last),
        .m_valid(merge_result_valid),
        .m_ready(merge_result_pop),
        .m_data (merge_result_last),
        /* verilator lint_off PINCONNECTEMPTY */
        .count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    lg_fifo #(
        .WIDTH (1),
        .DEPTH (MERGE_DEPTH),
        .ADDR_W(6)
    ) u_merge_update (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(sub_aw_push && (sub_id == `LG_WID_UPDATE)),
        .s_ready(merge_update_ready),
        .s_data (sub_last),
        .m_valid(merge_update_valid),
        .m_ready(merge_update_pop),
        .m_data (merge_update_last),
        /* verilator lint_off PINCONNECTEMPTY */
        .count  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    wire       merge_room = (sub_id == `LG_WID_UPDATE) ? merge_update_ready : merge_result_ready;

    // Port ownership
    reg  [1:0] port_owner_reg;
    reg        port_aw_done_reg;
    reg  [3:0] port_left_reg;
    wire       aw_in_ready;
    wire       w_in_ready;
    wire       single_ready = aw_in_ready && w_in_ready;
    wire       own_sub = (port_owner_reg == PORT_SUB);

    assign record_push = (port_owner_reg == PORT_RECORD) && single_ready;
    assign cmp_push    = (port_owner_reg == PORT_CMP) && single_ready;
    assign sub_aw_push = own_sub && !port_aw_done_reg && aw_in_ready;
    assign sub_pop     = sub_aw_push;

    wire sub_w_push = own_sub && (port_aw_done_reg || sub_aw_push) && w_in_ready && buf_valid;
    wire sub_end = sub_w_push && (port_left_reg == 4'd0);

    assign buf_pop = sub_w_push;

    // Next owner, chosen as the port comes free. Records go before the next
    // sub-burst, and record and completion take turns between themselves.
    wire       port_free = (port_owner_reg == PORT_IDLE) || record_push || cmp_push || sub_end;
    wire       sub_request = sub_valid && !sub_pop && !abort_hold && merge_room;
    wire [1:0] rec_request = {cmp_request && !cmp_push, record_request && !record_push};
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0] rec_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire       rec_grant_index;
    wire       rec_grant_valid;
    wire       rec_take = port_free && rec_grant_valid;
    wire       sub_take = port_free && !rec_grant_valid && sub_request;

    lg_rr_arb #(
        .N    (2),
        .IDX_W(1)
    ) u_rec_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (rec_request),
        .advance    (rec_take),
        .grant      (rec_grant),
        .grant_index(rec_grant_index),
        .grant_valid(rec_grant_valid)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            port_owner_reg   <= PORT_IDLE;
            port_aw_done_reg <= 1'b0;
        end else begin
            if (rec_take) begin
                port_owner_reg <= rec_grant_index ? PORT_CMP : PORT_RECORD;
            end else if (sub_take) begin
                port_owner_reg <= PORT_SUB;
            end else if (port_free) begin
                port_owner_reg <= PORT_IDLE;
            end
            if (sub_take) begin
                port_aw_done_reg <= 1'b0;
            end else if (sub_aw_push) begin
                port_aw_done_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (sub_take) begin
            port_left_reg <= sub_len;
        end else if (sub_w_push) begin
            port_left_reg <= port_left_reg - 1'b1;
        end
    end

    // Records sit at their offset in the beat
    reg [`LG_DATA_W-1:0] record_beat;
    reg [`LG_STRB_W-1:0] record_strb;
    reg [`LG_DATA_W-1:0] cmp_beat;
    reg [`LG_STRB_W-1:0] cmp_strb;

    always @(*) begin
        record_beat                                      = {`LG_DATA_W{1'b0}};
        record_strb                                      = {`LG_STRB_W{1'b0}};
        record_beat[record_addr[5:4]*`LG_ER_W+:`LG_ER_W] = record_data;
        record_strb[record_addr[5:4]*16+:16]             = 16'hFFFF;
        cmp_beat                                         = {`LG_DATA_W{1'b0}};
        cmp_strb                                         = {`LG_STRB_W{1'b0}};
        cmp_beat[cmp_addr[5]*`LG_CR_W+:`LG_CR_W]         = cmp_data;
        cmp_strb[cmp_addr[5]*32+:32]                     = 32'hFFFFFFFF;
    end

    // AW and W skids
    reg             aw_in_valid;
    reg  [AW_W-1:0] aw_in;
    reg             w_in_valid;
    reg  [ W_W-1:0] w_in;
    wire            aw_out_valid;
    wire [AW_W-1:0] aw_out;
    wire            w_out_valid;
    wire [ W_W-1:0] w_out;

    always @(*) begin
        aw_in_valid = 1'b0;
        aw_in       = {AW_W{1'b0}};
        w_in_valid  = 1'b0;
        w_in        = {W_W{1'b0}};
        case (port_owner_reg)
            PORT_RECORD: begin
                aw_in_valid = record_push;
                aw_in       = {`LG_WID_ERROR, record_addr[`LG_ADDR_W-1:6], 6'd0, 8'd0};
                w_in_valid  = record_push;
                w_in        = {record_beat, record_strb, 1'b1};
            end
            PORT_CMP: begin
                aw_in_valid = cmp_push;
                aw_in       = {`LG_WID_COMPLETION, cmp_addr[`LG_ADDR_W-1:6], 6'd0, 8'd0};
                w_in_valid  = cmp_push;
                w_in        = {cmp_beat, cmp_strb, 1'b1};
            end
            PORT_SUB: begin
                aw_in_valid = sub_aw_push;
                aw_in       = {sub_id, sub_addr, 6'd0, 4'd0, sub_len};
                w_in_valid  = sub_w_push;
                w_in        = {buf_head, port_left_reg == 4'd0};
            end
            default: begin
            end
        endcase
    end

    lg_skid #(
        .WIDTH     (AW_W),
        .RESET_DATA(1)
    ) u_aw_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(aw_in_valid),
        .s_ready(aw_in_ready),
        .s_data (aw_in),
        .m_valid(aw_out_valid),
        .m_ready(m_axi_wr_awready),
        .m_data (aw_out)
    );

    lg_skid #(
        .WIDTH(W_W)
    ) u_w_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(w_in_valid),
        .s_ready(w_in_ready),
        .s_data (w_in),
        .m_valid(w_out_valid),
        .m_ready(m_axi_wr_wready),
        .m_data (w_out)
    );

    assign m_axi_wr_awvalid = aw_out_valid;
    assign m_axi_wr_awid    = aw_out[AW_W-1-:`LG_WR_ID_W];
    assign m_axi_wr_awaddr  = aw_out[8+:`LG_ADDR_W];
    assign m_axi_wr_awlen   = aw_out[7:0];
    assign m_axi_wr_awsize  = `LG_AXI_SIZE_64B;
    assign m_axi_wr_awburst = `LG_AXI_BURST_INCR;
    assign m_axi_wr_awcache = 4'b0011;
    assign m_axi_wr_awprot  = 3'b000;
    assign m_axi_wr_wvalid  = w_out_valid;
    assign m_axi_wr_wdata   = w_out[W_W-1-:`LG_DATA_W];
    assign m_axi_wr_wstrb   = w_out[1+:`LG_STRB_W];
    assign m_axi_wr_wlast   = w_out[0];

    // B responses enter a skid, so BREADY comes from a register. A response
    // of a sub-burst that is not the last of its source burst is taken here
    // and only its failure is kept.
    wire                   bq_valid;
    wire                   bq_ready;
    wire [        B_W-1:0] bq;
    wire [`LG_WR_ID_W-1:0] bq_id = bq[B_W-1-:`LG_WR_ID_W];
    wire [            1:0] bq_resp = bq[1:0];

    lg_skid #(
        .WIDTH(B_W)
    ) u_b_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(m_axi_wr_bvalid),
        .s_ready(m_axi_wr_bready),
        .s_data ({m_axi_wr_bid, m_axi_wr_bresp}),
        .m_valid(bq_valid),
        .m_ready(bq_ready),
        .m_data (bq)
    );

    wire       bq_result = (bq_id == `LG_WID_RESULT) && merge_result_valid;
    wire       bq_update = (bq_id == `LG_WID_UPDATE) && merge_update_valid;
    wire       bq_inner = (bq_result && !merge_result_last) || (bq_update && !merge_update_last);
    wire       bq_take = bq_valid && bq_ready;
    wire       bq_bad = bq_resp[1];

    reg        result_failed_reg;
    reg  [1:0] result_first_reg;
    reg        update_failed_reg;
    reg  [1:0] update_first_reg;

    assign bq_ready         = bq_inner || b_ready;
    assign merge_result_pop = bq_take && bq_result;
    assign merge_update_pop = bq_take && bq_update;

    always @(posedge clk) begin
        if (!rst_n) begin
            result_failed_reg <= 1'b0;
            result_first_reg  <= `LG_AXI_RESP_OKAY;
            update_failed_reg <= 1'b0;
            update_first_reg  <= `LG_AXI_RESP_OKAY;
        end else begin
            if (merge_result_pop) begin
                if (merge_result_last) begin
                    result_failed_reg <= 1'b0;
                end else if (bq_bad && !result_failed_reg) begin
                    result_failed_reg <= 1'b1;
                    result_first_reg  <= bq_resp;
                end
            end
            if (merge_update_pop) begin
                if (merge_update_last) begin
                    update_failed_reg <= 1'b0;
                end else if (bq_bad && !update_failed_reg) begin
                    update_failed_reg <= 1'b1;
                    update_first_reg  <= bq_resp;
                end
            end
        end
    end

    assign b_valid = bq_valid && !bq_inner;
    assign b_id = bq_id;
    assign b_resp  = (bq_result && result_failed_reg) ? result_first_reg :
                     (bq_update && update_failed_reg) ? update_first_reg : bq_resp;

endmodule
