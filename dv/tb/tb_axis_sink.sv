// AXI4-Stream sink with random and long stalls
module tb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         tvalid,
    output logic         tready,
    input  logic [511:0] tdata,
    input  logic [ 63:0] tkeep,
    input  logic         tlast,
    input  logic [ 71:0] tuser
);
  import tb_pkg::*;

  int hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
      hold = 0;
    end else begin
      if (tvalid && tready) begin
        last_activity = cycle;
        $fdisplay(dump_fd, "S %0d %0h %0h %0d %0h", cycle, tuser, tkeep, tlast, tdata);
      end

      // A long stall now and then holds TREADY low for sink_hold cycles
      if (hold > 0) begin
        hold--;
        tready <= 1'b0;
      end else if (sink_hold > 0 && chance(1)) begin
        hold = sink_hold;
        tready <= 1'b0;
      end else begin
        tready <= !chance(sink_stall);
      end
    end
  end

endmodule
