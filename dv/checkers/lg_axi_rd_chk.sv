// AXI4 read master rules at one read port of the engine
module lg_axi_rd_chk #(
    parameter bit PORT = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         arvalid,
    input logic         arready,
    input logic [  5:0] arid,
    input logic [ 63:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         rvalid,
    input logic         rready,
    input logic [  5:0] rid,
    input logic [  1:0] rresp,
    input logic         rlast
);

  // Beats still owed per ID, one entry per burst
  int remaining[64][$];
  int bursts;
  bit unexpected_beat;
  bit wrong_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 64; id++) remaining[id].delete();
      bursts = 0;
      unexpected_beat <= 1'b0;
      wrong_last <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        remaining[arid].push_back(int'(arlen) + 1);
        bursts++;
      end
      if (rvalid && rready) begin
        if (remaining[rid].size() == 0) begin
          unexpected_beat <= 1'b1;
        end else begin
          remaining[rid][0]--;
          if (rlast != (remaining[rid][0] == 0)) wrong_last <= 1'b1;
          if (remaining[rid][0] == 0) begin
            void'(remaining[rid].pop_front());
            bursts--;
          end
        end
      end
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !rready)
  else $error("read port: ARVALID or RREADY high in reset");

  // Address channel held while stalled
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arcache, arprot}))
  else $error("read port: AR changed or dropped while stalled");

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000)
  else $error("read port: ARSIZE %0d ARBURST %0d ARCACHE %0h ARPROT %0h", arsize, arburst, arcache, arprot);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen <= 8'd63)
  else $error("read port: ARLEN %0d over 63", arlen);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[5:0] == 6'd0)
  else $error("read port: ARADDR %0h not 64-byte aligned", araddr);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> {1'b0, araddr[11:6]} + arlen[6:0] <= 7'd63)
  else $error("read port: burst at %0h of %0d beats crosses 4 KB", araddr, arlen + 1);

  // Port choice is the XOR of address bits 63 to 12
  a_ar_port :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ^araddr[63:12] == PORT)
  else $error("read port %0d: burst at %0h belongs to the other port", PORT, araddr);

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bursts <= 256)
  else $error("read port: %0d bursts outstanding", bursts);

  // Responses
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rresp, rlast}))
  else $error("read port: R changed while stalled");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !unexpected_beat)
  else $error("read port: R beat for an ID with no burst outstanding");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_last)
  else $error("read port: RLAST not on the last beat of a burst");

endmodule
