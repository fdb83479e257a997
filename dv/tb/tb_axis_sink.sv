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
  int low;
  logic ready;

  // In fair mode TREADY is low for at most fair_stall cycles in a row
  bit fair;
  int fair_stall;

  initial begin
    fair = $test$plusargs("fair");
    if (!$value$plusargs("fair_stall=%d", fair_stall)) fair_stall = 2;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
      hold = 0;
      low = 0;
    end else begin
      if (tvalid && tready) begin
        last_activity = cycle;
        $fdisplay(dump_fd, "S %0d %0h %0h %0d %0h", cycle, tuser, tkeep, tlast, tdata);
      end

      // A long stall now and then holds TREADY low for sink_hold cycles
      if (fair && low >= fair_stall) begin
        hold  = 0;
        ready = 1'b1;
      end else if (hold > 0) begin
        hold--;
        ready = 1'b0;
      end else if (sink_hold > 0 && chance(1)) begin
        hold  = sink_hold;
        ready = 1'b0;
      end else begin
        ready = !chance(sink_stall);
      end
      tready <= ready;
      low = ready ? 0 : low + 1;
    end
  end

endmodule
