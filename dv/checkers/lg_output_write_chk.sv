`include "lg_defines.vh"

// Sub-burst, beat buffer and B merge rules of lg_output_write
module lg_output_write_chk #(
    parameter int BufferDepth = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axi_wr_awvalid,
    input logic                   m_axi_wr_awready,
    input logic [`LG_WR_ID_W-1:0] m_axi_wr_awid,
    input logic [            7:0] m_axi_wr_awlen,
    input logic                   m_axi_wr_wvalid,
    input logic                   m_axi_wr_wready,
    input logic                   m_axi_wr_wlast,
    input logic                   m_axi_wr_bvalid,
    input logic                   m_axi_wr_bready,
    input logic [`LG_WR_ID_W-1:0] m_axi_wr_bid,
    input logic [            1:0] m_axi_wr_bresp,
    input logic                   b_valid,
    input logic                   b_ready,
    input logic [`LG_WR_ID_W-1:0] b_id,
    input logic [            1:0] b_resp,
    input logic                   abort_hold,
    input logic                   result_aw_push,
    input logic [            6:0] result_aw_beats,
    input logic                   result_w_valid,
    input logic                   result_w_ready,
    input logic                   result_w_last,
    input logic                   uw_aw_push,
    input logic [`LG_BEATS_W-1:0] uw_beats,
    input logic                   uw_valid,
    input logic                   uw_ready,
    input logic                   uw_last,
    input logic                   beat_push,
    input logic                   buf_pop,
    input logic                   buf_valid,
    input logic                   sub_aw_push,
    input logic [            3:0] sub_len,
    input logic                   sub_take,
    input logic                   own_sub,
    input logic                   port_aw_done,
    input logic                   w_in_ready,
    input logic [            1:0] merge_push,
    input logic [            1:0] merge_ready
);

    localparam bit Result = 1'b0;
    localparam bit Update = 1'b1;

    function automatic bit merged(input logic [`LG_WR_ID_W-1:0] id);
        return (id == `LG_WID_RESULT) || (id == `LG_WID_UPDATE);
    endfunction

    // Beat buffer occupancy
    int buffered;

    always @(posedge clk) begin
        if (!rst_n) buffered <= 0;
        else buffered <= buffered + int'(beat_push) - int'(buf_pop);
    end

    // Source bursts as the sources declare them. Each AW of a result or
    // update ID on the port counts toward the oldest open source burst of its
    // ID, and the sub-burst that completes it is its last. Every B of a
    // sub-burst is folded into the source burst's response, which must then
    // leave toward lg_output_resp exactly once.
    int         declared       [ 2] [$];
    int         split          [ 2] [$];
    int         source_beats   [ 2];
    int         sent_beats     [ 2];
    bit         sub_last       [ 2] [$];
    bit         failed         [ 2];
    logic [1:0] first_resp     [ 2];
    logic [1:0] expected       [16] [$];
    bit         wrong_count;
    bit         wrong_split;
    bit         wrong_response;
    bit         extra_response;
    bit         lost_sub_burst;
    bit         inner_failure;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < 2; c++) begin
                declared[c].delete();
                split[c].delete();
                sub_last[c].delete();
                source_beats[c] = 0;
                sent_beats[c]   = 0;
                failed[c]       = 1'b0;
            end
            for (int id = 0; id < 16; id++) expected[id].delete();
            wrong_count    <= 1'b0;
            wrong_split    <= 1'b0;
            wrong_response <= 1'b0;
            extra_response <= 1'b0;
            lost_sub_burst <= 1'b0;
            inner_failure  <= 1'b0;
        end else begin
            inner_failure <= 1'b0;
            if (result_aw_push) begin
                declared[Result].push_back(int'(result_aw_beats));
                split[Result].push_back(int'(result_aw_beats));
            end
            if (uw_aw_push) begin
                declared[Update].push_back(int'(uw_beats));
                split[Update].push_back(int'(uw_beats));
            end

            // Beats taken from each source against its declared count
            if (result_w_valid && result_w_ready) begin
                source_beats[Result]++;
                if (declared[Result].size() == 0) begin
                    wrong_count <= 1'b1;
                end else if (result_w_last != (source_beats[Result] == declared[Result][0])) begin
                    wrong_count <= 1'b1;
                end
                if (result_w_last) begin
                    source_beats[Result] = 0;
                    if (declared[Result].size() != 0) void'(declared[Result].pop_front());
                end
            end
            if (uw_valid && uw_ready) begin
                source_beats[Update]++;
                if (declared[Update].size() == 0) begin
                    wrong_count <= 1'b1;
                end else if (uw_last != (source_beats[Update] == declared[Update][0])) begin
                    wrong_count <= 1'b1;
                end
                if (uw_last) begin
                    source_beats[Update] = 0;
                    if (declared[Update].size() != 0) void'(declared[Update].pop_front());
                end
            end

            // Sub-bursts on the port
            if (m_axi_wr_awvalid && m_axi_wr_awready && merged(m_axi_wr_awid)) begin
                bit c;
                c = (m_axi_wr_awid == `LG_WID_UPDATE);
                sent_beats[c] += int'(m_axi_wr_awlen) + 1;
                if (split[c].size() == 0 || sent_beats[c] > split[c][0]) begin
                    wrong_split <= 1'b1;
                    sub_last[c].push_back(1'b1);
                end else if (sent_beats[c] == split[c][0]) begin
                    void'(split[c].pop_front());
                    sent_beats[c] = 0;
                    sub_last[c].push_back(1'b1);
                end else begin
                    sub_last[c].push_back(1'b0);
                end
            end

            // B responses in, merged responses out
            if (m_axi_wr_bvalid && m_axi_wr_bready) begin
                bit c;
                c = (m_axi_wr_bid == `LG_WID_UPDATE);
                if (!merged(m_axi_wr_bid)) begin
                    expected[m_axi_wr_bid].push_back(m_axi_wr_bresp);
                end else if (sub_last[c].size() == 0) begin
                    extra_response <= 1'b1;
                end else begin
                    if (m_axi_wr_bresp[1] && !failed[c]) begin
                        failed[c]     = 1'b1;
                        first_resp[c] = m_axi_wr_bresp;
                    end
                    if (m_axi_wr_bresp[1] && !sub_last[c][0]) inner_failure <= 1'b1;
                    if (sub_last[c].pop_front()) begin
                        expected[m_axi_wr_bid].push_back(
                            failed[c] ? first_resp[c] : m_axi_wr_bresp);
                        failed[c] = 1'b0;
                    end
                end
            end
            if (b_valid && b_ready) begin
                if (expected[b_id].size() == 0) extra_response <= 1'b1;
                else if (expected[b_id].pop_front() != b_resp) wrong_response <= 1'b1;
            end
            if (merge_push[0] && !merge_ready[0] || merge_push[1] && !merge_ready[1]) begin
                lost_sub_burst <= 1'b1;
            end
        end
    end

    // WVALID stays high from a burst's first beat to its last
    logic w_open_reg;

    always @(posedge clk) begin
        if (!rst_n) w_open_reg <= 1'b0;
        else if (m_axi_wr_wvalid && m_axi_wr_wready) w_open_reg <= !m_axi_wr_wlast;
    end

    a_w_continuous :
    assert property (@(posedge clk) disable iff (!rst_n) w_open_reg |-> m_axi_wr_wvalid)
    else $error("lg_output_write: WVALID dropped inside a burst");

    a_sub_length :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_awvalid && merged(
        m_axi_wr_awid
    ) |-> m_axi_wr_awlen < 8'(`LG_WR_BURST_BEATS))
    else $error("lg_output_write: burst of %0d beats on ID %0d", m_axi_wr_awlen + 1, m_axi_wr_awid);

    a_record_length :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_awvalid && !merged(
        m_axi_wr_awid
    ) |-> m_axi_wr_awlen == 8'd0)
    else $error("lg_output_write: record burst of %0d beats", m_axi_wr_awlen + 1);

    a_source_count :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong_count)
    else $error("lg_output_write: a source's last flag disagrees with its declared beats");

    a_split :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong_split)
    else $error("lg_output_write: sub-bursts do not add up to their source burst");

    a_merged_once :
    assert property (@(posedge clk) disable iff (!rst_n) !extra_response)
    else $error("lg_output_write: B response with no burst to answer");

    a_merged_response :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong_response)
    else $error("lg_output_write: merged BRESP is not the first failure of its sub-bursts");

    a_merge_room :
    assert property (@(posedge clk) disable iff (!rst_n) !lost_sub_burst)
    else $error("lg_output_write: sub-burst sent with its merge FIFO full");

    // Store and forward
    a_buffer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) buffered >= 0 && buffered <= BufferDepth)
    else $error("lg_output_write: beat buffer holds %0d beats", buffered);

    a_buffer_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (result_w_valid && result_w_ready) || (uw_valid && uw_ready) |-> beat_push)
    else $error("lg_output_write: source beat taken but not buffered");

    a_whole_sub_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        sub_aw_push |-> buffered >= int'(sub_len) + 1)
    else $error("lg_output_write: AW sent with %0d of %0d beats buffered", buffered, sub_len + 1);

    a_buffer_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_sub && (port_aw_done || sub_aw_push) && w_in_ready |-> buf_valid)
    else $error("lg_output_write: sub-burst beat missing from the buffer");

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) sub_take |-> !abort_hold)
    else $error("lg_output_write: sub-burst started during an abort hold");

    c_hold_wait :
    cover property (@(posedge clk) disable iff (!rst_n) abort_hold && buffered != 0);
    c_full :
    cover property (@(posedge clk) disable iff (!rst_n) buffered == BufferDepth);
    c_failed_inner :
    cover property (@(posedge clk) disable iff (!rst_n) inner_failure);

endmodule

bind lg_output_write lg_output_write_chk #(
    .BufferDepth(BUFFER_DEPTH)
) u_write_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_wr_awvalid(m_axi_wr_awvalid),
    .m_axi_wr_awready(m_axi_wr_awready),
    .m_axi_wr_awid(m_axi_wr_awid),
    .m_axi_wr_awlen(m_axi_wr_awlen),
    .m_axi_wr_wvalid(m_axi_wr_wvalid),
    .m_axi_wr_wready(m_axi_wr_wready),
    .m_axi_wr_wlast(m_axi_wr_wlast),
    .m_axi_wr_bvalid(m_axi_wr_bvalid),
    .m_axi_wr_bready(m_axi_wr_bready),
    .m_axi_wr_bid(m_axi_wr_bid),
    .m_axi_wr_bresp(m_axi_wr_bresp),
    .b_valid(b_valid),
    .b_ready(b_ready),
    .b_id(b_id),
    .b_resp(b_resp),
    .abort_hold(abort_hold),
    .result_aw_push(result_aw_push),
    .result_aw_beats(result_aw_beats),
    .result_w_valid(result_w_valid),
    .result_w_ready(result_w_ready),
    .result_w_last(result_w_last),
    .uw_aw_push(uw_aw_push),
    .uw_beats(uw_beats),
    .uw_valid(uw_valid),
    .uw_ready(uw_ready),
    .uw_last(uw_last),
    .beat_push(beat_push),
    .buf_pop(buf_pop),
    .buf_valid(buf_valid),
    .sub_aw_push(sub_aw_push),
    .sub_len(sub_len),
    .sub_take(sub_take),
    .own_sub(own_sub),
    .port_aw_done(port_aw_done_reg),
    .w_in_ready(w_in_ready),
    .merge_push({
        sub_aw_push && (sub_id == `LG_WID_UPDATE), sub_aw_push && (sub_id == `LG_WID_RESULT)
    }),
    .merge_ready({merge_update_ready, merge_result_ready})
);
