// Gate-level testbench: the reset check from X and one top-level case for check.py
`timescale 1ns / 1ps
`include "lg_defines.vh"

module tb_gate_case;

    localparam [63:0] MEM_BASE = 64'h1_0000_0000;
    localparam MEM_LINES = 16384;
    localparam READ_LATENCY = 20;
    localparam WRITE_LATENCY = 4;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    reg flop_check_hold = 1'b0;

    // The X flop check of the netlists runs while the clock is held
    always #5 if (!flop_check_hold) clk = ~clk;

    // AXI4-Lite
    reg          s_axil_awvalid;
    wire         s_axil_awready;
    reg  [ 15:0] s_axil_awaddr;
    reg  [  2:0] s_axil_awprot;
    reg          s_axil_wvalid;
    wire         s_axil_wready;
    reg  [ 31:0] s_axil_wdata;
    reg  [  3:0] s_axil_wstrb;
    wire         s_axil_bvalid;
    reg          s_axil_bready;
    wire [  1:0] s_axil_bresp;
    reg          s_axil_arvalid;
    wire         s_axil_arready;
    reg  [ 15:0] s_axil_araddr;
    reg  [  2:0] s_axil_arprot;
    wire         s_axil_rvalid;
    reg          s_axil_rready;
    wire [ 31:0] s_axil_rdata;
    wire [  1:0] s_axil_rresp;
    wire         irq;

    // Read ports
    wire         m_axi_rd0_arvalid;
    reg          m_axi_rd0_arready;
    wire [  5:0] m_axi_rd0_arid;
    wire [ 63:0] m_axi_rd0_araddr;
    wire [  7:0] m_axi_rd0_arlen;
    wire [  2:0] m_axi_rd0_arsize;
    wire [  1:0] m_axi_rd0_arburst;
    wire [  3:0] m_axi_rd0_arcache;
    wire [  2:0] m_axi_rd0_arprot;
    reg          m_axi_rd0_rvalid;
    wire         m_axi_rd0_rready;
    reg  [  5:0] m_axi_rd0_rid;
    reg  [511:0] m_axi_rd0_rdata;
    reg  [  1:0] m_axi_rd0_rresp;
    reg          m_axi_rd0_rlast;
    wire         m_axi_rd1_arvalid;
    reg          m_axi_rd1_arready;
    wire [  5:0] m_axi_rd1_arid;
    wire [ 63:0] m_axi_rd1_araddr;
    wire [  7:0] m_axi_rd1_arlen;
    wire [  2:0] m_axi_rd1_arsize;
    wire [  1:0] m_axi_rd1_arburst;
    wire [  3:0] m_axi_rd1_arcache;
    wire [  2:0] m_axi_rd1_arprot;
    reg          m_axi_rd1_rvalid;
    wire         m_axi_rd1_rready;
    reg  [  5:0] m_axi_rd1_rid;
    reg  [511:0] m_axi_rd1_rdata;
    reg  [  1:0] m_axi_rd1_rresp;
    reg          m_axi_rd1_rlast;

    // Write port
    wire         m_axi_wr_awvalid;
    reg          m_axi_wr_awready;
    wire [  3:0] m_axi_wr_awid;
    wire [ 63:0] m_axi_wr_awaddr;
    wire [  7:0] m_axi_wr_awlen;
    wire [  2:0] m_axi_wr_awsize;
    wire [  1:0] m_axi_wr_awburst;
    wire [  3:0] m_axi_wr_awcache;
    wire [  2:0] m_axi_wr_awprot;
    wire         m_axi_wr_wvalid;
    reg          m_axi_wr_wready;
    wire [511:0] m_axi_wr_wdata;
    wire [ 63:0] m_axi_wr_wstrb;
    wire         m_axi_wr_wlast;
    reg          m_axi_wr_bvalid;
    wire         m_axi_wr_bready;
    reg  [  3:0] m_axi_wr_bid;
    reg  [  1:0] m_axi_wr_bresp;

    // Stream port
    wire         m_axis_tvalid;
    reg          m_axis_tready;
    wire [511:0] m_axis_tdata;
    wire [ 63:0] m_axis_tkeep;
    wire         m_axis_tlast;
    wire [ 71:0] m_axis_tuser;

    lg_top u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awvalid   (s_axil_awvalid),
        .s_axil_awready   (s_axil_awready),
        .s_axil_awaddr    (s_axil_awaddr),
        .s_axil_awprot    (s_axil_awprot),
        .s_axil_wvalid    (s_axil_wvalid),
        .s_axil_wready    (s_axil_wready),
        .s_axil_wdata     (s_axil_wdata),
        .s_axil_wstrb     (s_axil_wstrb),
        .s_axil_bvalid    (s_axil_bvalid),
        .s_axil_bready    (s_axil_bready),
        .s_axil_bresp     (s_axil_bresp),
        .s_axil_arvalid   (s_axil_arvalid),
        .s_axil_arready   (s_axil_arready),
        .s_axil_araddr    (s_axil_araddr),
        .s_axil_arprot    (s_axil_arprot),
        .s_axil_rvalid    (s_axil_rvalid),
        .s_axil_rready    (s_axil_rready),
        .s_axil_rdata     (s_axil_rdata),
        .s_axil_rresp     (s_axil_rresp),
        .irq              (irq),
        .m_axi_rd0_arvalid(m_axi_rd0_arvalid),
        .m_axi_rd0_arready(m_axi_rd0_arready),
        .m_axi_rd0_arid   (m_axi_rd0_arid),
        .m_axi_rd0_araddr (m_axi_rd0_araddr),
        .m_axi_rd0_arlen  (m_axi_rd0_arlen),
        .m_axi_rd0_arsize (m_axi_rd0_arsize),
        .m_axi_rd0_arburst(m_axi_rd0_arburst),
        .m_axi_rd0_arcache(m_axi_rd0_arcache),
        .m_axi_rd0_arprot (m_axi_rd0_arprot),
        .m_axi_rd0_rvalid (m_axi_rd0_rvalid),
        .m_axi_rd0_rready (m_axi_rd0_rready),
        .m_axi_rd0_rid    (m_axi_rd0_rid),
        .m_axi_rd0_rdata  (m_axi_rd0_rdata),
        .m_axi_rd0_rresp  (m_axi_rd0_rresp),
        .m_axi_rd0_rlast  (m_axi_rd0_rlast),
        .m_axi_rd1_arvalid(m_axi_rd1_arvalid),
        .m_axi_rd1_arready(m_axi_rd1_arready),
        .m_axi_rd1_arid   (m_axi_rd1_arid),
        .m_axi_rd1_araddr (m_axi_rd1_araddr),
        .m_axi_rd1_arlen  (m_axi_rd1_arlen),
        .m_axi_rd1_arsize (m_axi_rd1_arsize),
        .m_axi_rd1_arburst(m_axi_rd1_arburst),
        .m_axi_rd1_arcache(m_axi_rd1_arcache),
        .m_axi_rd1_arprot (m_axi_rd1_arprot),
        .m_axi_rd1_rvalid (m_axi_rd1_rvalid),
        .m_axi_rd1_rready (m_axi_rd1_rready),
        .m_axi_rd1_rid    (m_axi_rd1_rid),
        .m_axi_rd1_rdata  (m_axi_rd1_rdata),
        .m_axi_rd1_rresp  (m_axi_rd1_rresp),
        .m_axi_rd1_rlast  (m_axi_rd1_rlast),
        .m_axi_wr_awvalid (m_axi_wr_awvalid),
        .m_axi_wr_awready (m_axi_wr_awready),
        .m_axi_wr_awid    (m_axi_wr_awid),
        .m_axi_wr_awaddr  (m_axi_wr_awaddr),
        .m_axi_wr_awlen   (m_axi_wr_awlen),
        .m_axi_wr_awsize  (m_axi_wr_awsize),
        .m_axi_wr_awburst (m_axi_wr_awburst),
        .m_axi_wr_awcache (m_axi_wr_awcache),
        .m_axi_wr_awprot  (m_axi_wr_awprot),
        .m_axi_wr_wvalid  (m_axi_wr_wvalid),
        .m_axi_wr_wready  (m_axi_wr_wready),
        .m_axi_wr_wdata   (m_axi_wr_wdata),
        .m_axi_wr_wstrb   (m_axi_wr_wstrb),
        .m_axi_wr_wlast   (m_axi_wr_wlast),
        .m_axi_wr_bvalid  (m_axi_wr_bvalid),
        .m_axi_wr_bready  (m_axi_wr_bready),
        .m_axi_wr_bid     (m_axi_wr_bid),
        .m_axi_wr_bresp   (m_axi_wr_bresp),
        .m_axis_tvalid    (m_axis_tvalid),
        .m_axis_tready    (m_axis_tready),
        .m_axis_tdata     (m_axis_tdata),
        .m_axis_tkeep     (m_axis_tkeep),
        .m_axis_tlast     (m_axis_tlast),
        .m_axis_tuser     (m_axis_tuser)
    );

    // Log and memory
    integer      dump_fd;
    integer      errors;
    reg   [63:0] cycle;
    reg  [511:0] mem               [0:MEM_LINES-1];

    task fail;
        input [8*200:1] message;
        begin
            errors = errors + 1;
            $display("[%0d] ERROR: %0s", cycle, message);
            $fdisplay(dump_fd, "X %0d %0s", cycle, message);
            $fflush;
        end
    endtask

    function in_window;
        input [63:0] address;
        begin
            in_window = address >= MEM_BASE && address < MEM_BASE + 64 * MEM_LINES;
        end
    endfunction

    function [511:0] mem_read_line;
        input [63:0] address;
        reg [63:0] offset;
        begin
            offset = address - MEM_BASE;
            mem_read_line = in_window(address) ? mem[offset[63:6]] : 512'd0;
        end
    endfunction

    task mem_write_line;
        input [63:0] address;
        input [511:0] data;
        input [63:0] strobe;
        reg [ 63:0] offset;
        reg [511:0] line;
        integer     b;
        begin
            if (!in_window(address)) begin
                fail("write outside the testbench memory");
            end else begin
                offset = address - MEM_BASE;
                line   = mem[offset[63:6]];
                for (b = 0; b < 64; b = b + 1) begin
                    if (strobe[b]) line[8*b+:8] = data[8*b+:8];
                end
                mem[offset[63:6]] = line;
            end
        end
    endtask

    always @(posedge clk) cycle <= cycle + 64'd1;

    // Handshake outputs must stay known once reset has been applied
    reg     reset_seen = 1'b0;
    integer unknown_count = 0;

    always @(posedge clk) begin
        if (!rst_n) reset_seen <= 1'b1;
        if (reset_seen && unknown_count < 10 && ^{s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                            s_axil_rvalid, irq, m_axi_rd0_arvalid, m_axi_rd0_rready,
                            m_axi_rd1_arvalid, m_axi_rd1_rready, m_axi_wr_awvalid,
                            m_axi_wr_wvalid, m_axi_wr_bready, m_axis_tvalid} === 1'bx) begin
            fail("unknown value on a VALID, READY or irq output");
            $display("  AXI4-Lite awready %b wready %b bvalid %b arready %b rvalid %b, irq %b", s_axil_awready,
                     s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq);
            $display("  rd0 arvalid %b rready %b, rd1 arvalid %b rready %b", m_axi_rd0_arvalid,
                     m_axi_rd0_rready, m_axi_rd1_arvalid, m_axi_rd1_rready);
            $display("  wr awvalid %b wvalid %b bready %b, stream tvalid %b", m_axi_wr_awvalid,
                     m_axi_wr_wvalid, m_axi_wr_bready, m_axis_tvalid);
            $fflush;
            unknown_count = unknown_count + 1;
        end
    end

    // Read address trace for a run that stalls (+trace_reads)
    reg trace_reads = 1'b0;

    initial trace_reads = $test$plusargs("trace_reads");

    always @(posedge clk) begin
        if (trace_reads && rst_n && m_axi_rd0_arvalid && m_axi_rd0_arready)
            $display("[%0d] rd0 AR id %0d addr %0h len %0d", cycle, m_axi_rd0_arid, m_axi_rd0_araddr,
                     m_axi_rd0_arlen);
        if (trace_reads && rst_n && m_axi_rd1_arvalid && m_axi_rd1_arready)
            $display("[%0d] rd1 AR id %0d addr %0h len %0d", cycle, m_axi_rd1_arid, m_axi_rd1_araddr,
                     m_axi_rd1_arlen);
    end

    // Waveform of one instance for comparing runs (GATE_DUMP=<scope>)
`ifdef GATE_DUMP_SCOPE
    initial begin
        $dumpfile("gate_dump.vcd");
        $dumpvars(1, `GATE_DUMP_SCOPE);
    end
`endif

    // Read ports: each answers its bursts in order after a fixed latency
    reg  [63:0] rd_address [0:1][0:255];
    reg  [ 8:0] rd_length  [0:1][0:255];
    reg  [ 5:0] rd_id      [0:1][0:255];
    reg  [63:0] rd_due     [0:1][0:255];
    reg  [ 7:0] rd_head    [0:1];
    reg  [ 7:0] rd_tail    [0:1];
    reg  [ 8:0] rd_count   [0:1];
    reg  [ 8:0] rd_beat    [0:1];
    integer     outstanding_reads;
    integer     port;

    wire        ar_valid   [0:1];
    wire [63:0] ar_address [0:1];
    wire [ 7:0] ar_length  [0:1];
    wire [ 5:0] ar_id      [0:1];
    wire        r_ready    [0:1];

    assign ar_valid[0]   = m_axi_rd0_arvalid;
    assign ar_valid[1]   = m_axi_rd1_arvalid;
    assign ar_address[0] = m_axi_rd0_araddr;
    assign ar_address[1] = m_axi_rd1_araddr;
    assign ar_length[0]  = m_axi_rd0_arlen;
    assign ar_length[1]  = m_axi_rd1_arlen;
    assign ar_id[0]      = m_axi_rd0_arid;
    assign ar_id[1]      = m_axi_rd1_arid;
    assign r_ready[0]    = m_axi_rd0_rready;
    assign r_ready[1]    = m_axi_rd1_rready;

    // Presents the head burst's next beat on a port, or nothing
    task next_beat;
        input integer p;
        reg [  7:0] head;
        reg [ 63:0] address;
        reg         present;
        reg [511:0] data;
        reg         last;
        begin
            head    = rd_head[p];
            present = rd_count[p] != 0 && rd_due[p][head] <= cycle;
            address = (rd_address[p][head] & ~64'h3F) + 64 * rd_beat[p];
            data    = mem_read_line(address);
            last    = rd_beat[p] + 1 == rd_length[p][head];
            if (present && !in_window(address)) fail("read outside the testbench memory");
            if (p == 0) begin
                m_axi_rd0_rvalid <= present;
                m_axi_rd0_rid    <= rd_id[p][head];
                m_axi_rd0_rdata  <= data;
                m_axi_rd0_rresp  <= 2'b00;
                m_axi_rd0_rlast  <= last;
            end else begin
                m_axi_rd1_rvalid <= present;
                m_axi_rd1_rid    <= rd_id[p][head];
                m_axi_rd1_rdata  <= data;
                m_axi_rd1_rresp  <= 2'b00;
                m_axi_rd1_rlast  <= last;
            end
        end
    endtask

    always @(posedge clk) begin
        if (!rst_n) begin
            for (port = 0; port < 2; port = port + 1) begin
                rd_head[port]  = 8'd0;
                rd_tail[port]  = 8'd0;
                rd_count[port] = 9'd0;
                rd_beat[port]  = 9'd0;
            end
            outstanding_reads = 0;
            m_axi_rd0_arready <= 1'b0;
            m_axi_rd1_arready <= 1'b0;
            m_axi_rd0_rvalid  <= 1'b0;
            m_axi_rd1_rvalid  <= 1'b0;
        end else begin
            for (port = 0; port < 2; port = port + 1) begin
                // Address channel
                if (ar_valid[port] && (port == 0 ? m_axi_rd0_arready : m_axi_rd1_arready)) begin
                    rd_address[port][rd_tail[port]] = ar_address[port];
                    rd_length[port][rd_tail[port]]  = ar_length[port] + 9'd1;
                    rd_id[port][rd_tail[port]]      = ar_id[port];
                    rd_due[port][rd_tail[port]]     = cycle + READ_LATENCY;
                    rd_tail[port]                   = rd_tail[port] + 8'd1;
                    rd_count[port]                  = rd_count[port] + 9'd1;
                    outstanding_reads               = outstanding_reads + 1;
                end

                // Data channel
                if ((port == 0 ? m_axi_rd0_rvalid : m_axi_rd1_rvalid) && r_ready[port]) begin
                    rd_beat[port] = rd_beat[port] + 9'd1;
                    if (rd_beat[port] == rd_length[port][rd_head[port]]) begin
                        rd_beat[port]     = 9'd0;
                        rd_head[port]     = rd_head[port] + 8'd1;
                        rd_count[port]    = rd_count[port] - 9'd1;
                        outstanding_reads = outstanding_reads - 1;
                    end
                end
                if (!((port == 0 ? m_axi_rd0_rvalid : m_axi_rd1_rvalid) && !r_ready[port])) begin
                    next_beat(port);
                end
            end
            m_axi_rd0_arready <= rd_count[0] < 9'd250;
            m_axi_rd1_arready <= rd_count[1] < 9'd250;
        end
    end

    // Write port: beats wait for their burst address, responses follow in order
    reg  [63:0] aw_address [0:255];
    reg  [ 8:0] aw_length  [0:255];
    reg  [ 3:0] aw_id      [0:255];
    reg  [31:0] aw_number  [0:255];
    reg  [ 7:0] aw_head;
    reg  [ 7:0] aw_tail;
    reg  [ 8:0] aw_count;
    reg [511:0] w_data     [0:255];
    reg  [63:0] w_strobe   [0:255];
    reg         w_last     [0:255];
    reg  [ 7:0] w_head;
    reg  [ 7:0] w_tail;
    reg  [ 8:0] w_count;
    reg  [ 8:0] w_beat;
    reg  [ 3:0] b_id       [0:255];
    reg  [31:0] b_number   [0:255];
    reg  [63:0] b_due      [0:255];
    reg  [ 7:0] b_head;
    reg  [ 7:0] b_tail;
    reg  [ 8:0] b_count;
    reg  [31:0] bursts;
    integer     outstanding_writes;
    reg  [63:0] beat_address;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_head = 8'd0;
            aw_tail = 8'd0;
            aw_count = 9'd0;
            w_head = 8'd0;
            w_tail = 8'd0;
            w_count = 9'd0;
            w_beat = 9'd0;
            b_head = 8'd0;
            b_tail = 8'd0;
            b_count = 9'd0;
            outstanding_writes = 0;
            m_axi_wr_awready <= 1'b0;
            m_axi_wr_wready  <= 1'b0;
            m_axi_wr_bvalid  <= 1'b0;
        end else begin
            if (m_axi_wr_awvalid && m_axi_wr_awready) begin
                aw_address[aw_tail] = m_axi_wr_awaddr;
                aw_length[aw_tail]  = m_axi_wr_awlen + 9'd1;
                aw_id[aw_tail]      = m_axi_wr_awid;
                aw_number[aw_tail]  = bursts;
                $fdisplay(dump_fd, "A %0d %0d %0d %0h %0d", cycle, bursts, m_axi_wr_awid,
                          m_axi_wr_awaddr, m_axi_wr_awlen + 1);
                bursts             = bursts + 1;
                aw_tail            = aw_tail + 8'd1;
                aw_count           = aw_count + 9'd1;
                outstanding_writes = outstanding_writes + 1;
            end
            if (m_axi_wr_wvalid && m_axi_wr_wready) begin
                w_data[w_tail]   = m_axi_wr_wdata;
                w_strobe[w_tail] = m_axi_wr_wstrb;
                w_last[w_tail]   = m_axi_wr_wlast;
                w_tail           = w_tail + 8'd1;
                w_count          = w_count + 9'd1;
            end

            // Apply beats once their address is known
            while (aw_count != 0 && w_count != 0) begin
                beat_address = (aw_address[aw_head] & ~64'h3F) + 64 * w_beat;
                mem_write_line(beat_address, w_data[w_head], w_strobe[w_head]);
                $fdisplay(dump_fd, "W %0d %0d %0d %0h %0h %0h", cycle, aw_number[aw_head],
                          aw_id[aw_head], beat_address, w_strobe[w_head], w_data[w_head]);
                w_beat = w_beat + 9'd1;
                if (w_last[w_head] !== (w_beat == aw_length[aw_head])) fail("WLAST on the wrong beat");
                w_head  = w_head + 8'd1;
                w_count = w_count - 9'd1;
                if (w_beat == aw_length[aw_head]) begin
                    b_id[b_tail]     = aw_id[aw_head];
                    b_number[b_tail] = aw_number[aw_head];
                    b_due[b_tail]    = cycle + WRITE_LATENCY;
                    b_tail           = b_tail + 8'd1;
                    b_count          = b_count + 9'd1;
                    aw_head          = aw_head + 8'd1;
                    aw_count         = aw_count - 9'd1;
                    w_beat           = 9'd0;
                end
            end

            // Response channel
            if (m_axi_wr_bvalid && m_axi_wr_bready) begin
                $fdisplay(dump_fd, "B %0d %0d %0d %0d", cycle, b_number[b_head], b_id[b_head], 0);
                b_head             = b_head + 8'd1;
                b_count            = b_count - 9'd1;
                outstanding_writes = outstanding_writes - 1;
            end
            if (!(m_axi_wr_bvalid && !m_axi_wr_bready)) begin
                m_axi_wr_bvalid <= b_count != 0 && b_due[b_head] <= cycle;
                m_axi_wr_bid    <= b_id[b_head];
                m_axi_wr_bresp  <= 2'b00;
            end
            m_axi_wr_awready <= aw_count < 9'd250;
            m_axi_wr_wready  <= w_count < 9'd250;
        end
    end

    // Stream sink
    always @(posedge clk) begin
        m_axis_tready <= rst_n;
        if (rst_n && m_axis_tvalid && m_axis_tready) begin
            $fdisplay(dump_fd, "S %0d %0h %0h %0d %0h", cycle, m_axis_tuser, m_axis_tkeep,
                      m_axis_tlast, m_axis_tdata);
        end
    end

    // AXI4-Lite transfers: inputs change after the falling edge and are
    // sampled one time unit before the rising edge
    task axil_write;
        input [15:0] address;
        input [31:0] data;
        output [1:0] resp;
        integer spent;
        reg     address_done;
        reg     data_done;
        reg     address_hs;
        reg     data_hs;
        begin
            s_axil_awvalid = 1'b1;
            s_axil_awaddr  = address;
            s_axil_wvalid  = 1'b1;
            s_axil_wdata   = data;
            s_axil_wstrb   = 4'hF;
            address_done   = 1'b0;
            data_done      = 1'b0;
            spent          = 0;
            while (!(address_done && data_done) && spent < 5000) begin
                #4;
                address_hs = s_axil_awvalid && s_axil_awready;
                data_hs    = s_axil_wvalid && s_axil_wready;
                @(negedge clk);
                if (address_hs) begin
                    s_axil_awvalid = 1'b0;
                    address_done   = 1'b1;
                end
                if (data_hs) begin
                    s_axil_wvalid = 1'b0;
                    data_done     = 1'b1;
                end
                spent = spent + 1;
            end
            s_axil_bready = 1'b1;
            data_hs = 1'b0;
            while (!data_hs && spent < 5000) begin
                #4;
                data_hs = s_axil_bvalid;
                resp    = s_axil_bresp;
                @(negedge clk);
                spent = spent + 1;
            end
            s_axil_bready = 1'b0;
            if (spent >= 5000) begin
                fail("register write not answered");
                resp = 2'b11;
            end
        end
    endtask

    task axil_read;
        input [15:0] address;
        input address_taken;
        output [31:0] data;
        output [1:0] resp;
        integer spent;
        reg     handshake;
        begin
            s_axil_arvalid = !address_taken;
            s_axil_araddr  = address;
            spent          = 0;
            handshake      = address_taken;
            while (!handshake && spent < 5000) begin
                #4;
                handshake = s_axil_arready;
                @(negedge clk);
                spent = spent + 1;
            end
            s_axil_arvalid = 1'b0;
            s_axil_rready  = 1'b1;
            handshake      = 1'b0;
            while (!handshake && spent < 5000) begin
                #4;
                handshake = s_axil_rvalid;
                data      = s_axil_rdata;
                resp      = s_axil_rresp;
                @(negedge clk);
                spent = spent + 1;
            end
            s_axil_rready = 1'b0;
            if (spent >= 5000) begin
                fail("register read not answered");
                resp = 2'b11;
            end
        end
    endtask

    task reg_write;
        input [15:0] address;
        input [31:0] data;
        reg [1:0] resp;
        begin
            axil_write(address, data, resp);
            if (resp !== 2'b00) fail("register write answered with an error");
        end
    endtask

    task reg_read;
        input [15:0] address;
        output [31:0] data;
        reg [1:0] resp;
        begin
            axil_read(address, 1'b0, data, resp);
            if (resp !== 2'b00) fail("register read answered with an error");
        end
    endtask

    function [15:0] queue_reg;
        input [3:0] q;
        input [5:0] offset;
        begin
            queue_reg = `LG_REG_QUEUE_BASE + q * `LG_REG_QUEUE_STRIDE + offset;
        end
    endfunction

    // Firmware calls
    reg [63:0] sq_base [0:15];
    reg [ 3:0] sq_log  [0:15];
    reg [15:0] sq_tail [0:15];
    reg [63:0] cq_base [0:15];
    reg [ 3:0] cq_log  [0:15];
    reg [15:0] cq_head [0:15];
    integer    consumed[0:15];
    integer    timeout_cycles;

    task table_command;
        input [7:0] op;
        input [7:0] t;
        reg [31:0] status;
        reg [63:0] start;
        begin
            reg_write(`LG_REG_TBL_CMD, {16'd0, op, t});
            start = cycle;
            reg_read(`LG_REG_TBL_CMD_STAT, status);
            while (status[0] !== 1'b0 && cycle - start < timeout_cycles) reg_read(`LG_REG_TBL_CMD_STAT, status);
            if (status[0] !== 1'b0) fail("table command still pending");
            $fdisplay(dump_fd, "T %0d %0d %0d %0d %0d", cycle, op, t, status[7:4], status[13:8]);
        end
    endtask

    task do_reset;
        input integer cycles;
        integer q;
        begin
            rst_n          = 1'b0;
            s_axil_awvalid = 1'b0;
            s_axil_wvalid  = 1'b0;
            s_axil_arvalid = 1'b0;
            s_axil_bready  = 1'b0;
            s_axil_rready  = 1'b0;
            repeat (cycles) @(negedge clk);
            for (q = 0; q < 16; q = q + 1) begin
                sq_tail[q]  = 16'd0;
                cq_head[q]  = 16'd0;
                consumed[q] = 0;
            end
            $fdisplay(dump_fd, "K %0d reset", cycle);
            rst_n = 1'b1;
        end
    endtask

    // Read in the first cycle after reset: ARREADY must be high at that edge
    task reset_access;
        input integer cycles;
        input [15:0] address;
        input [31:0] expected;
        reg [31:0] data;
        reg [ 1:0] resp;
        reg        ready;
        begin
            do_reset(cycles);
            s_axil_arvalid = 1'b1;
            s_axil_araddr  = address;
            #4;
            ready = s_axil_arready;
            @(negedge clk);
            if (ready !== 1'b1) fail("AXI4-Lite read not accepted in the first cycle after reset");
            axil_read(address, ready === 1'b1, data, resp);
            if (data !== expected || resp !== 2'b00) fail("first read after reset gave the wrong data");
        end
    endtask

    task wait_status;
        input [15:0] address;
        input [31:0] mask;
        input [31:0] value;
        input [63:0] limit;
        reg [31:0] data;
        reg [63:0] start;
        begin
            start = cycle;
            reg_read(address, data);
            while ((data & mask) !== value && cycle - start <= limit) reg_read(address, data);
            if ((data & mask) !== value) fail("register never reached the value waited for");
        end
    endtask

    task lg_queue_setup;
        input [3:0] q;
        input [63:0] sq;
        input [3:0] sq_entries_log;
        input [63:0] cq;
        input [3:0] cq_entries_log;
        begin
            sq_base[q]  = sq;
            sq_log[q]   = sq_entries_log;
            sq_tail[q]  = 16'd0;
            cq_base[q]  = cq;
            cq_log[q]   = cq_entries_log;
            cq_head[q]  = 16'd0;
            consumed[q] = 0;
            reg_write(queue_reg(q, `LG_REG_Q_SQ_BASE_LO), sq[31:0]);
            reg_write(queue_reg(q, `LG_REG_Q_SQ_BASE_HI), sq[63:32]);
            reg_write(queue_reg(q, `LG_REG_Q_SQ_SIZE), sq_entries_log);
            reg_write(queue_reg(q, `LG_REG_Q_CQ_BASE_LO), cq[31:0]);
            reg_write(queue_reg(q, `LG_REG_Q_CQ_BASE_HI), cq[63:32]);
            reg_write(queue_reg(q, `LG_REG_Q_CQ_SIZE), cq_entries_log);
            reg_write(queue_reg(q, `LG_REG_Q_CMD), 32'd1);
        end
    endtask

    // Descriptor words in the order of the lg_submit script line
    reg [63:0] arg[0:19];

    task lg_submit;
        reg [1023:0] d;
        reg [  63:0] slot;
        reg [  31:0] head;
        reg [  63:0] start;
        reg [   3:0] q;
        begin
            q     = arg[0][3:0];
            start = cycle;
            reg_read(queue_reg(q, `LG_REG_Q_SQ_HEAD), head);
            while (((sq_tail[q] - head[15:0]) & 16'hFFFF) >= (1 << sq_log[q])
                   && cycle - start < timeout_cycles) begin
                reg_read(queue_reg(q, `LG_REG_Q_SQ_HEAD), head);
            end
            d          = 1024'd0;
            d[7:0]     = arg[1][7:0];
            d[15:8]    = arg[2][7:0];
            d[23:16]   = arg[3][7:0];
            d[31:24]   = arg[4][7:0];
            d[63:32]   = arg[5][31:0];
            d[127:64]  = arg[6];
            d[159:128] = arg[7][31:0];
            d[191:160] = arg[8][31:0];
            d[255:192] = arg[9];
            d[319:256] = arg[10];
            d[383:320] = arg[11];
            d[447:384] = arg[12];
            d[479:448] = arg[13][31:0];
            d[575:512] = arg[14];
            d[639:576] = arg[15];
            d[671:640] = arg[16][31:0];
            d[703:672] = arg[17][31:0];
            slot       = sq_base[q] + 128 * (sq_tail[q] % (1 << sq_log[q]));
            mem_write_line(slot, d[511:0], {64{1'b1}});
            mem_write_line(slot + 64, d[1023:512], {64{1'b1}});
            sq_tail[q] = sq_tail[q] + 16'd1;
            $fdisplay(dump_fd, "J %0d %0d %0h", cycle, q, arg[5][31:0]);
            reg_write(queue_reg(q, `LG_REG_Q_SQ_TAIL), {16'd0, sq_tail[q]});
        end
    endtask

    // Consumes completion records until n have been taken from queue q
    task lg_cq_consume;
        input [3:0] q;
        input integer n;
        input [63:0] limit;
        reg [ 31:0] tail;
        reg [ 63:0] start;
        reg [ 63:0] address;
        reg [511:0] line;
        begin
            start = cycle;
            while (consumed[q] < n && cycle - start <= limit) begin
                reg_read(queue_reg(q, `LG_REG_Q_CQ_TAIL), tail);
                while (cq_head[q] != tail[15:0]) begin
                    address = cq_base[q] + 32 * (cq_head[q] % (1 << cq_log[q]));
                    line    = mem_read_line(address);
                    $fdisplay(dump_fd, "C %0d %0d %0d %0h", cycle, q, cq_head[q],
                              address[5] ? line[511:256] : line[255:0]);
                    cq_head[q]  = cq_head[q] + 16'd1;
                    consumed[q] = consumed[q] + 1;
                    reg_write(queue_reg(q, `LG_REG_Q_CQ_HEAD), {16'd0, cq_head[q]});
                end
            end
            if (consumed[q] < n) fail("completion records missing after the wait limit");
        end
    endtask

    task finish_test;
        reg [63:0] start;
        begin
            start = cycle;
            while ((outstanding_reads != 0 || outstanding_writes != 0) && cycle - start < 20000) begin
                @(negedge clk);
            end
            if (outstanding_reads != 0) fail("reads still unanswered at the end");
            if (outstanding_writes != 0) fail("writes still open at the end");
            wait_status(`LG_REG_STATUS, 32'h2, 32'h2, 20000);
        end
    endtask

    // Memory image of the case
    reg [8*2048:1] text;
    reg [  8*32:1] command;

    task load_memory;
        input [8*512:1] path;
        integer    fd;
        integer    count;
        reg [ 7:0] kind;
        reg [63:0] address;
        reg [511:0] data;
        reg [ 63:0] offset;
        begin
            fd = $fopen(path, "r");
            if (fd == 0) begin
                fail("cannot open the memory image");
            end else begin
                while ($fgets(text, fd) != 0) begin
                    command = 0;
                    count = $sscanf(text, "%s %h %h", command, address, data);
                    if (command == "L" && count == 3 && in_window(address)) begin
                        offset = address - MEM_BASE;
                        mem[offset[63:6]] = data;
                    end else if (command != 0) begin
                        // Generated regions, error ranges and far lines are not modelled here
                        fail("memory image line not supported by the gate-level testbench");
                    end
                end
                $fclose(fd);
            end
        end
    endtask

    // Script
    reg     [8*512:1] case_dir;
    reg     [ 8*64:1] name;
    integer           script_fd;
    integer           line_count;
    integer           k;
    integer           max_cycles;
    reg     [   31:0] data;

    // Reset check from X: every flop and RAM word is still unknown here
    `include "tb_gate_reset_check.vh"

    initial begin
        errors         = 0;
        dump_fd        = 0;
        cycle          = 64'd0;
        bursts         = 32'd0;
        timeout_cycles = 200000;
        if ($test$plusargs("reset_check")) begin
            reset_check;
            if (errors != 0) $display("FAIL: %0d testbench errors", errors);
            if (!$test$plusargs("case")) $finish;
            @(negedge clk);
            cycle = 64'd0;
        end

        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        s_axil_arvalid = 1'b0;
        s_axil_bready  = 1'b0;
        s_axil_rready  = 1'b0;
        s_axil_awaddr  = 16'd0;
        s_axil_awprot  = 3'd0;
        s_axil_araddr  = 16'd0;
        s_axil_arprot  = 3'd0;
        s_axil_wdata   = 32'd0;
        s_axil_wstrb   = 4'd0;
        for (k = 0; k < MEM_LINES; k = k + 1) mem[k] = 512'd0;
        if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
        if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
        dump_fd = $fopen({case_dir, "/dump.txt"}, "w");
        load_memory({case_dir, "/mem.txt"});
        script_fd = $fopen({case_dir, "/script.txt"}, "r");
        if (script_fd == 0) fail("cannot open the script");
        @(negedge clk);

        while (script_fd != 0 && $fgets(text, script_fd) != 0) begin
            for (k = 0; k < 20; k = k + 1) arg[k] = 64'd0;
            command = 0;
            line_count = $sscanf(text, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                                 command, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5], arg[6],
                                 arg[7], arg[8], arg[9], arg[10], arg[11], arg[12], arg[13],
                                 arg[14], arg[15], arg[16], arg[17], arg[18], arg[19]);
            if (command == "reset") begin
                do_reset(arg[0]);
            end else if (command == "reset_access") begin
                reset_access(arg[0], arg[1][15:0], arg[2][31:0]);
            end else if (command == "wait_init") begin
                wait_status(`LG_REG_STATUS, 32'h1, 32'h1, arg[0]);
            end else if (command == "queue") begin
                lg_queue_setup(arg[0][3:0], arg[1], arg[2][3:0], arg[3], arg[4][3:0]);
            end else if (command == "lg_table_define") begin
                reg_write(`LG_REG_TBL_BASE_LO, arg[2][31:0]);
                reg_write(`LG_REG_TBL_BASE_HI, arg[2][63:32]);
                reg_write(`LG_REG_TBL_ROWS_LO, arg[3][31:0]);
                reg_write(`LG_REG_TBL_ROWS_HI, arg[3][63:32]);
                reg_write(`LG_REG_TBL_DIM, arg[4][31:0]);
                reg_write(`LG_REG_TBL_FMT, arg[5][31:0] | (arg[7][31:0] << 8));
                reg_write(`LG_REG_TBL_STRIDE, arg[6][31:0]);
                reg_write(`LG_REG_TBL_GEN, arg[1][31:0]);
                table_command(8'd1, arg[0][7:0]);
            end else if (command == "lg_table_activate") begin
                reg_write(`LG_REG_TBL_GEN, arg[1][31:0]);
                table_command(8'd2, arg[0][7:0]);
            end else if (command == "lg_set_weight") begin
                reg_write(queue_reg(arg[0][3:0], `LG_REG_Q_WEIGHT), arg[1][31:0]);
            end else if (command == "lg_submit") begin
                lg_submit;
            end else if (command == "wait_cq") begin
                lg_cq_consume(arg[0][3:0], arg[1], arg[2]);
            end else if (command == "delay") begin
                repeat (arg[0]) @(negedge clk);
            end else if (command == "mark") begin
                k = $sscanf(text, "mark %s", name);
                $fdisplay(dump_fd, "K %0d %0s", cycle, name);
            end else if (command == "end") begin
                finish_test;
                $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
                $fclose(dump_fd);
                $display("end of script at cycle %0d, %0d errors", cycle, errors);
                $finish;
            end else if (command != 0) begin
                fail("script command not supported by the gate-level testbench");
            end
        end
        fail("script ended without an end line");
        $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
        $fclose(dump_fd);
        $finish;
    end

    // Cycle limit
    always @(posedge clk) begin
        if (cycle >= max_cycles) begin
            fail("cycle limit reached");
            $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
            $fclose(dump_fd);
            $finish;
        end
    end

endmodule
