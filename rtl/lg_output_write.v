`include "lg_defines.vh"

// Write port of lg_output, owned by one requester at a time for a whole burst.
// Error and completion records, one beat each, go before result and update
// bursts, so a record waits for at most the burst that owns the port. The
// record former gives at most one record every four cycles and each record
// kind has at most eight writes without a response, so the bursts still get
// the port. Within the two groups the turn goes round robin.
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
    input  wire                   result_request,
    output wire                   result_grant,
    input  wire                   result_aw_valid,
    output wire                   result_aw_push,
    input  wire [ `LG_ADDR_W-1:0] result_aw_addr,
    input  wire [            6:0] result_aw_beats,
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
    input  wire [`LG_BEATS_W-1:0] uw_beats,
    input  wire [ `LG_DATA_W-1:0] uw_data,
    input  wire [ `LG_STRB_W-1:0] uw_strb,
    input  wire                   uw_last
);

    localparam AW_W = `LG_WR_ID_W + `LG_ADDR_W + 8;
    localparam W_W = `LG_DATA_W + `LG_STRB_W + 1;

    // Write channel owners
    localparam [1:0] OWN_RESULT = 2'd0;
    localparam [1:0] OWN_RECORD = 2'd1;
    localparam [1:0] OWN_CMP = 2'd2;
    localparam [1:0] OWN_UPDATE = 2'd3;

    // Ownership
    reg ch_busy_reg;
    reg [1:0] ch_owner_reg;
    reg ch_aw_done_reg;
    wire record_waiting = record_request || cmp_request;
    wire [3:0] ch_request = {
        uw_valid && !record_waiting, cmp_request, record_request, result_request && !record_waiting
    };
    /* verilator lint_off UNUSEDSIGNAL */
    // The index form of the grant is enough
    wire [3:0] ch_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [1:0] ch_grant_index;
    wire ch_grant_valid;
    wire ch_take = !ch_busy_reg && ch_grant_valid;
    wire own_result = ch_busy_reg && (ch_owner_reg == OWN_RESULT);
    wire own_record = ch_busy_reg && (ch_owner_reg == OWN_RECORD);
    wire own_cmp = ch_busy_reg && (ch_owner_reg == OWN_CMP);
    wire own_update = ch_busy_reg && (ch_owner_reg == OWN_UPDATE);

    lg_rr_arb #(
        .N    (4),
        .IDX_W(2)
    ) u_ch_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (ch_busy_reg ? 4'd0 : ch_request),
        .advance    (ch_take),
        .grant      (ch_grant),
        .grant_index(ch_grant_index),
        .grant_valid(ch_grant_valid)
    );

    assign result_grant = ch_take && (ch_grant_index == OWN_RESULT);

    // AW and W skids
    wire            aw_in_ready;
    wire            w_in_ready;
    reg             aw_in_valid;
    reg  [AW_W-1:0] aw_in;
    reg             w_in_valid;
    reg  [ W_W-1:0] w_in;
    wire            aw_out_valid;
    wire [AW_W-1:0] aw_out;
    wire            w_out_valid;
    wire [ W_W-1:0] w_out;
    wire            single_ready = aw_in_ready && w_in_ready;
    wire            uw_aw_push = own_update && !ch_aw_done_reg && aw_in_ready;
    wire            uw_w_push = own_update && ch_aw_done_reg && w_in_ready && uw_valid;

    assign record_push    = own_record && single_ready;
    assign cmp_push       = own_cmp && single_ready;
    assign result_aw_push = own_result && result_aw_valid && aw_in_ready;
    assign result_w_ready = own_result && w_in_ready;
    assign uw_ready       = uw_w_push;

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

    always @(*) begin
        aw_in_valid = 1'b0;
        aw_in       = {AW_W{1'b0}};
        w_in_valid  = 1'b0;
        w_in        = {W_W{1'b0}};
        case (ch_owner_reg)
            OWN_RESULT: begin
                aw_in_valid = result_aw_push;
                aw_in       = {`LG_WID_RESULT, result_aw_addr, 1'b0, result_aw_beats - 1'b1};
                w_in_valid  = own_result && result_w_valid;
                w_in        = {result_w_data, result_w_strb, result_w_last};
            end
            OWN_RECORD: begin
                aw_in_valid = record_push;
                aw_in       = {`LG_WID_ERROR, record_addr[`LG_ADDR_W-1:6], 6'd0, 8'd0};
                w_in_valid  = record_push;
                w_in        = {record_beat, record_strb, 1'b1};
            end
            OWN_CMP: begin
                aw_in_valid = cmp_push;
                aw_in       = {`LG_WID_COMPLETION, cmp_addr[`LG_ADDR_W-1:6], 6'd0, 8'd0};
                w_in_valid  = cmp_push;
                w_in        = {cmp_beat, cmp_strb, 1'b1};
            end
            default: begin
                aw_in_valid = uw_aw_push;
                aw_in = {`LG_WID_UPDATE, uw_addr[`LG_ADDR_W-1:6], 6'd0, 1'b0, uw_beats - 1'b1};
                w_in_valid = uw_w_push;
                w_in = {uw_data, uw_strb, uw_last};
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

    // Release after the owner's last beat
    wire ch_release = (own_result && result_done) || record_push || cmp_push || (uw_w_push && uw_last);

    always @(posedge clk) begin
        if (!rst_n) begin
            ch_busy_reg    <= 1'b0;
            ch_owner_reg   <= OWN_RESULT;
            ch_aw_done_reg <= 1'b0;
        end else begin
            if (ch_take) begin
                ch_busy_reg    <= 1'b1;
                ch_owner_reg   <= ch_grant_index;
                ch_aw_done_reg <= 1'b0;
            end else if (ch_release) begin
                ch_busy_reg <= 1'b0;
            end
            if (uw_aw_push) begin
                ch_aw_done_reg <= 1'b1;
            end
        end
    end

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

endmodule
