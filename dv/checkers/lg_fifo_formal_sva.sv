// Concurrent forms of the lg_fifo proof properties
module lg_fifo_formal_sva #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ ADDR_W:0] count
);

  logic push;
  logic pop;
  logic pick;
  logic [ADDR_W+1:0] shadow_count;
  logic tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [ADDR_W+1:0] ahead;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // One word in eight is followed
  always @(posedge clk) pick <= ($urandom % 8) == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_count <= '0;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      shadow_count <= shadow_count + (ADDR_W + 2)'(push) - (ADDR_W + 2)'(pop);
      if (!tracking) begin
        if (push && pick) begin
          tracking <= 1'b1;
          tracked_data <= s_data;
          ahead <= shadow_count - (ADDR_W + 2)'(pop);
        end
      end else if (pop) begin
        if (ahead == 0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end
  end

  a_fifo_limit :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count <= (ADDR_W + 2)'(DEPTH));

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) (ADDR_W + 2)'(count) == shadow_count);

  a_fifo_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (shadow_count != (ADDR_W + 2)'(DEPTH)));

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (shadow_count != 0));

  a_fifo_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < shadow_count);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && ahead == 0 |-> m_data == tracked_data);

endmodule

bind lg_fifo lg_fifo_formal_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_formal_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
