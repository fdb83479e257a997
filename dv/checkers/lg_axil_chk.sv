// AXI4-Lite slave rules at the register port
module lg_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [15:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [15:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        irq
);

  int addresses;
  int data;
  int responses;
  int reads;
  int read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      addresses = 0;
      data = 0;
      responses = 0;
      reads = 0;
      read_data = 0;
    end else begin
      if (awvalid && awready) addresses++;
      if (wvalid && wready) data++;
      if (bvalid && bready) responses++;
      if (arvalid && arready) reads++;
      if (rvalid && rready) read_data++;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !awready && !wready && !bvalid && !arready && !rvalid && !irq)
  else $error("register port: ready, valid or irq high in reset");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("register port: B changed while stalled");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
  else $error("register port: R changed while stalled");

  // A response needs both halves of its write, and read data its address
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> responses < addresses && responses < data)
  else $error("register port: write response before its address and data");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_data < reads)
  else $error("register port: read data without a read address");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00 || bresp == 2'b10)
  else $error("register port: write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00 || rresp == 2'b10)
  else $error("register port: read response other than OKAY or SLVERR");

endmodule
