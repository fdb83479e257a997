// Order, drop and hold rules of lg_drop_fifo, against a shadow queue
module lg_drop_fifo_chk #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 4,
    parameter int ADDR_W      = 2,
    parameter int NUM_ENTRIES = 512,
    parameter int ENTRY_W     = 9,
    parameter int ENTRY_LSB   = 0,
    parameter int BEATS_W     = 7,
    parameter int BEATS_LSB   = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [       ADDR_W:0] count,
    input logic [NUM_ENTRIES-1:0] entry_orphan,
    input logic                   drop_valid,
    input logic                   drop_ready,
    input logic [    ENTRY_W-1:0] drop_entry,
    input logic [    BEATS_W-1:0] drop_beats
);

  typedef struct {
    logic [WIDTH-1:0] data;
    int orphan_cycles;
  } item_t;

  item_t shadow[$];
  bit wrong_data;
  bit wrong_drop;
  bit wrong_count;
  bit late_drop;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ENTRY_W-1:0] entry_of(logic [WIDTH-1:0] data);
    return data[ENTRY_LSB+:ENTRY_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Checks compare the shadow with the FIFO as both stood before this edge.
  // A request whose entry has shown as an orphan for two cycles must be on
  // offer for a drop.
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      wrong_data <= 1'b0;
      wrong_drop <= 1'b0;
      wrong_count <= 1'b0;
      late_drop <= 1'b0;
    end else begin
      automatic bit found = 1'b0;
      if (int'(count) != shadow.size()) wrong_count <= 1'b1;
      foreach (shadow[i]) begin
        if (shadow[i].orphan_cycles >= 2 && !drop_valid) late_drop <= 1'b1;
      end
      if (drop_valid && drop_ready) begin
        if (!entry_orphan[drop_entry]) wrong_drop <= 1'b1;
        foreach (shadow[i]) begin
          if (!found && entry_of(shadow[i].data) == drop_entry
              && shadow[i].data[BEATS_LSB+:BEATS_W] == drop_beats && shadow[i].orphan_cycles > 0) begin
            found = 1'b1;
            shadow.delete(i);
          end
        end
        if (!found) wrong_drop <= 1'b1;
      end
      if (m_valid && m_ready) begin
        if (shadow.size() == 0) wrong_data <= 1'b1;
        else if (shadow.pop_front().data != m_data) wrong_data <= 1'b1;
      end
      foreach (shadow[i]) begin
        if (entry_orphan[entry_of(shadow[i].data)]) shadow[i].orphan_cycles++;
      end
      if (s_valid && s_ready) begin
        item_t item;
        item.data = s_data;
        item.orphan_cycles = entry_orphan[entry_of(s_data)] ? 1 : 0;
        shadow.push_back(item);
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_data)
  else $error("lg_drop_fifo %m: live request out of order, corrupted or from an empty FIFO");

  a_drop_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_drop)
  else $error("lg_drop_fifo %m: dropped a request that is not a held orphan");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !wrong_count)
  else $error("lg_drop_fifo %m: count differs from the requests held");

  a_drop_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !late_drop)
  else $error("lg_drop_fifo %m: orphan request held two cycles without a drop on offer");

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("lg_drop_fifo %m: count %0d over DEPTH", count);

  // The head stays on offer until taken, unless its entry became an orphan
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> (m_valid && $stable(
      m_data
  )) || entry_orphan[entry_of(
      $past(m_data)
  )])
  else $error("lg_drop_fifo %m: live output changed while stalled");

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0 && !m_valid && !drop_valid)
  else $error("lg_drop_fifo %m: not empty after reset");

endmodule

bind lg_drop_fifo lg_drop_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .ADDR_W     (ADDR_W),
    .NUM_ENTRIES(NUM_ENTRIES),
    .ENTRY_W    (ENTRY_W),
    .ENTRY_LSB  (ENTRY_LSB),
    .BEATS_W    (BEATS_W),
    .BEATS_LSB  (BEATS_LSB)
) u_drop_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .s_data      (s_data),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .count       (count),
    .entry_orphan(entry_orphan),
    .drop_valid  (drop_valid),
    .drop_ready  (drop_ready),
    .drop_entry  (drop_entry),
    .drop_beats  (drop_beats)
);
