// AXI4 write master rules at the engine's write port
module lg_axi_wr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         wvalid,
    input logic         wready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  3:0] bid,
    input logic [  1:0] bresp
);

  // W bursts may run ahead of their AW, so both sides queue their lengths
  int address_lengths[$];
  int data_lengths[$];
  int beats;
  int open_bursts[16];
  bit wrong_last;
  bit unexpected_response;

  always @(posedge clk) begin
    if (!rst_n) begin
      address_lengths.delete();
      data_lengths.delete();
      beats = 0;
      for (int id = 0; id < 16; id++) open_bursts[id] = 0;
      wrong_last <= 1'b0;
      unexpected_response <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        address_lengths.push_back(int'(awlen) + 1);
        open_bursts[awid]++;
      end
      if (wvalid && wready) begin
        beats++;
        if (wlast) begin
          data_lengths.push_back(beats);
          beats = 0;
        end
      end
      while (address_lengths.size() != 0 && data_lengths.size() != 0) begin
        if (address_lengths[0] != data_lengths[0]) wrong_last <= 1'b1;
        void'(address_lengths.pop_front());
        void'(data_lengths.pop_front());
      end
      if (address_lengths.size() != 0 && beats > address_lengths[0]) wrong_last <= 1'b1;
      if (bvalid && bready) begin
        if (open_bursts[bid] == 0) unexpected_response <= 1'b1;
        else open_bursts[bid]--;
      end
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready)
  else $error("write port: AWVALID, WVALID or BREADY high in reset");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
  else $error("write port: AW changed or dropped while stalled");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("write port: W changed or dropped while stalled");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awsize == 3'd6 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000 && awid <= 4'd3)
  else $error("write port: AWSIZE %0d AWBURST %0d AWCACHE %0h AWPROT %0h AWID %0d", awsize, awburst,
              awcache, awprot, awid);

  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen <= 8'd63)
  else $error("write port: AWLEN %0d over 63", awlen);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[5:0] == 6'd0)
  else $error("write port: AWADDR %0h not 64-byte aligned", awaddr);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> {1'b0, awaddr[11:6]} + awlen[6:0] <= 7'd63)
  else $error("write port: burst at %0h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_last)
  else $error("write port: WLAST does not close the burst after AWLEN+1 beats");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("write port: B changed while stalled");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !unexpected_response)
  else $error("write port: B response with no burst of its ID open");

endmodule
