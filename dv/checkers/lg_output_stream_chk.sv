// Order and room rules of the stream packet buffer, against a shadow queue
module lg_output_stream_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             read_valid,
    input logic             out_ready
);

  logic [WIDTH-1:0] shadow[$];
  bit wrong_data;
  bit underflow;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      wrong_data <= 1'b0;
      underflow <= 1'b0;
    end else begin
      if (m_valid && m_ready) begin
        if (shadow.size() == 0) underflow <= 1'b1;
        else if (shadow.pop_front() != m_data) wrong_data <= 1'b1;
      end
      if (s_valid && s_ready) shadow.push_back(s_data);
    end
  end

  // lg_output reserves room before a packet is read out of its lane
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_ready)
  else $error("stream buffer: a beat was offered without reserved room");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> out_ready)
  else $error("stream buffer: a RAM read landed in a full output FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) shadow.size() <= DEPTH)
  else $error("stream buffer: more beats held than it has room for");

  assert property (@(posedge clk) disable iff (!rst_n) !wrong_data && !underflow)
  else $error("stream buffer: beats out of order, changed or invented");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("stream buffer: output changed while held");

endmodule
