// Formal harness for lg_fifo: occupancy, ready and valid, order and data
module lg_fifo_formal #(
    parameter WIDTH  = 4,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             pick
);

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire [ ADDR_W:0] count;

  lg_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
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

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Occupancy from the handshakes alone
  reg [ADDR_W+1:0] shadow_count;

  always @(posedge clk) begin
    if (!rst_n) shadow_count <= 0;
    else shadow_count <= shadow_count + push - pop;
  end

  // One word picked at random, with the number of words ahead of it
  reg              tracking;
  reg [ WIDTH-1:0] tracked_data;
  reg [ADDR_W+1:0] ahead;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= 0;
    end else if (!tracking) begin
      if (push && pick) begin
        tracking     <= 1'b1;
        tracked_data <= s_data;
        ahead        <= shadow_count - pop;
      end
    end else if (pop) begin
      if (ahead == 0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // Pointer and storage invariants, so that induction closes at depth one
  wire [ADDR_W:0] wr_sum = u_dut.rd_ptr_reg + shadow_count;
  wire [ADDR_W:0] wr_expect = (wr_sum >= DEPTH) ? wr_sum - DEPTH : wr_sum;
  wire [ADDR_W:0] head_sum = u_dut.rd_ptr_reg + ahead;
  wire [ADDR_W:0] head_slot = (head_sum >= DEPTH) ? head_sum - DEPTH : head_sum;

  always @(*) begin
    if (reset_seen) begin
      assert (u_dut.rd_ptr_reg < DEPTH);
      assert (u_dut.wr_ptr_reg == wr_expect);
      if (tracking) assert (u_dut.store_reg[head_slot[ADDR_W-1:0]*WIDTH+:WIDTH] == tracked_data);
    end
  end

  // Properties
  always @(*) begin
    if (reset_seen) begin
      assert (shadow_count <= DEPTH);
      assert (count == shadow_count);
      assert (s_ready == (shadow_count != DEPTH));
      assert (m_valid == (shadow_count != 0));
      if (tracking) assert (ahead < shadow_count);
      if (tracking && ahead == 0) assert (m_data == tracked_data);
    end
  end

  // Reachability
  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (shadow_count == DEPTH && pop);
      cover (push && pop);
      cover (tracking && ahead == DEPTH - 1);
    end
  end

endmodule
