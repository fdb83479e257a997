// Order, occupancy and hold rules of lg_fifo, against a shadow queue
module lg_fifo_chk #(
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

  logic [WIDTH-1:0] shadow[$];
  bit wrong_data;
  bit overflow;
  bit underflow;
  bit wrong_count;

  // Checks compare the shadow with the FIFO as both stood before this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      wrong_data <= 1'b0;
      overflow <= 1'b0;
      underflow <= 1'b0;
      wrong_count <= 1'b0;
    end else begin
      if (int'(count) != shadow.size()) wrong_count <= 1'b1;
      if (m_valid && m_ready) begin
        if (shadow.size() == 0) underflow <= 1'b1;
        else if (shadow.pop_front() != m_data) wrong_data <= 1'b1;
      end
      if (s_valid && s_ready) begin
        shadow.push_back(s_data);
        if (shadow.size() > DEPTH) overflow <= 1'b1;
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_data)
  else $error("lg_fifo %m: data out of order or corrupted");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else $error("lg_fifo %m: more than DEPTH entries accepted");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow)
  else $error("lg_fifo %m: output taken from an empty FIFO");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_count)
  else $error("lg_fifo %m: count differs from the entries held");

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("lg_fifo %m: count %0d over DEPTH", count);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("lg_fifo %m: output changed while stalled");

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0 && !m_valid)
  else $error("lg_fifo %m: not empty after reset");

endmodule
