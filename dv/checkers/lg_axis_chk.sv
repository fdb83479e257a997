// AXI4-Stream master rules at the result stream port
module lg_axis_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [511:0] tdata,
    input logic [ 63:0] tkeep,
    input logic         tlast,
    input logic [ 71:0] tuser
);

  logic in_packet;
  logic [71:0] packet_user;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (tvalid && tready) begin
      in_packet <= !tlast;
      packet_user <= tuser;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("stream port: TVALID high in reset");

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tuser}))
  else $error("stream port: beat changed or dropped while stalled");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep)
  else $error("stream port: TKEEP %0h before the last beat", tkeep);

  // The last beat keeps a run of bytes from byte 0
  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tlast |-> tkeep[0] && ((tkeep & (tkeep + 64'd1)) == 64'd0))
  else $error("stream port: TKEEP %0h on the last beat", tkeep);

  a_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[7:4] == 4'd0)
  else $error("stream port: TUSER[7:4] not zero");

  a_user_packet :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet |-> tuser == packet_user)
  else $error("stream port: TUSER changed inside a packet");

endmodule
