// Top-level testbench: engine, two-port memory, host, stream sink and watchdog
module tb_top;
  import tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic waiting;

  always #5 clk = ~clk;

  // AXI4-Lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Read ports
  logic m_axi_rd0_arvalid;
  logic m_axi_rd0_arready;
  logic [5:0] m_axi_rd0_arid;
  logic [63:0] m_axi_rd0_araddr;
  logic [7:0] m_axi_rd0_arlen;
  logic [2:0] m_axi_rd0_arsize;
  logic [1:0] m_axi_rd0_arburst;
  logic [3:0] m_axi_rd0_arcache;
  logic [2:0] m_axi_rd0_arprot;
  logic m_axi_rd0_rvalid;
  logic m_axi_rd0_rready;
  logic [5:0] m_axi_rd0_rid;
  logic [511:0] m_axi_rd0_rdata;
  logic [1:0] m_axi_rd0_rresp;
  logic m_axi_rd0_rlast;
  logic m_axi_rd1_arvalid;
  logic m_axi_rd1_arready;
  logic [5:0] m_axi_rd1_arid;
  logic [63:0] m_axi_rd1_araddr;
  logic [7:0] m_axi_rd1_arlen;
  logic [2:0] m_axi_rd1_arsize;
  logic [1:0] m_axi_rd1_arburst;
  logic [3:0] m_axi_rd1_arcache;
  logic [2:0] m_axi_rd1_arprot;
  logic m_axi_rd1_rvalid;
  logic m_axi_rd1_rready;
  logic [5:0] m_axi_rd1_rid;
  logic [511:0] m_axi_rd1_rdata;
  logic [1:0] m_axi_rd1_rresp;
  logic m_axi_rd1_rlast;

  // Write port
  logic m_axi_wr_awvalid;
  logic m_axi_wr_awready;
  logic [3:0] m_axi_wr_awid;
  logic [63:0] m_axi_wr_awaddr;
  logic [7:0] m_axi_wr_awlen;
  logic [2:0] m_axi_wr_awsize;
  logic [1:0] m_axi_wr_awburst;
  logic [3:0] m_axi_wr_awcache;
  logic [2:0] m_axi_wr_awprot;
  logic m_axi_wr_wvalid;
  logic m_axi_wr_wready;
  logic [511:0] m_axi_wr_wdata;
  logic [63:0] m_axi_wr_wstrb;
  logic m_axi_wr_wlast;
  logic m_axi_wr_bvalid;
  logic m_axi_wr_bready;
  logic [3:0] m_axi_wr_bid;
  logic [1:0] m_axi_wr_bresp;

  // Stream port
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [511:0] m_axis_tdata;
  logic [63:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [71:0] m_axis_tuser;

  lg_top u_dut (.*);

  tb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .irq    (irq),
      .waiting(waiting)
  );

  tb_axi_rd_mem #(
      .PORT(0)
  ) u_rd0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_rd0_arvalid),
      .arready(m_axi_rd0_arready),
      .arid   (m_axi_rd0_arid),
      .araddr (m_axi_rd0_araddr),
      .arlen  (m_axi_rd0_arlen),
      .rvalid (m_axi_rd0_rvalid),
      .rready (m_axi_rd0_rready),
      .rid    (m_axi_rd0_rid),
      .rdata  (m_axi_rd0_rdata),
      .rresp  (m_axi_rd0_rresp),
      .rlast  (m_axi_rd0_rlast)
  );

  tb_axi_rd_mem #(
      .PORT(1)
  ) u_rd1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_rd1_arvalid),
      .arready(m_axi_rd1_arready),
      .arid   (m_axi_rd1_arid),
      .araddr (m_axi_rd1_araddr),
      .arlen  (m_axi_rd1_arlen),
      .rvalid (m_axi_rd1_rvalid),
      .rready (m_axi_rd1_rready),
      .rid    (m_axi_rd1_rid),
      .rdata  (m_axi_rd1_rdata),
      .rresp  (m_axi_rd1_rresp),
      .rlast  (m_axi_rd1_rlast)
  );

  tb_axi_wr_mem u_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_wr_awvalid),
      .awready(m_axi_wr_awready),
      .awid   (m_axi_wr_awid),
      .awaddr (m_axi_wr_awaddr),
      .awlen  (m_axi_wr_awlen),
      .wvalid (m_axi_wr_wvalid),
      .wready (m_axi_wr_wready),
      .wdata  (m_axi_wr_wdata),
      .wstrb  (m_axi_wr_wstrb),
      .wlast  (m_axi_wr_wlast),
      .bvalid (m_axi_wr_bvalid),
      .bready (m_axi_wr_bready),
      .bid    (m_axi_wr_bid),
      .bresp  (m_axi_wr_bresp)
  );

  tb_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tuser (m_axis_tuser)
  );

  // Watchdog: a cycle limit, and no transfer for hang_limit cycles while
  // the host waits for the engine
  longint unsigned max_cycles;
  longint unsigned hang_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("hang_limit=%d", hang_limit)) hang_limit = 20000;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!waiting) last_activity = cycle;
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
      $fclose(dump_fd);
      $finish;
    end
    // The host stops its wait, reads the queue registers and ends the test
    if (waiting && stop_request == 0 && cycle - last_activity > hang_limit) begin
      fail($sformatf("watchdog: no transfer on any port for %0d cycles while waiting (reads open %0d/%0d, writes open %0d)",
                     hang_limit, outstanding_reads[0], outstanding_reads[1], outstanding_writes));
      stop_request = 1;
    end
  end

endmodule
