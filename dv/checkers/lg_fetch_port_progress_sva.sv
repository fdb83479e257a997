`include "lg_defines.vh"

// Progress bounds of lg_fetch_port, in cycles. Both start at zero, which
// turns the checks off, until a test sets them, because they hold only while
// the memory takes every AR at once and answers within a fixed latency, and
// the landing and stream sinks never stall.
package lg_fetch_port_progress_pkg;
  int return_bound;
  int abort_bound;
  int return_worst;
  int abort_worst;
endpackage

// Concurrent forms of the progress bounds of the lg_fetch_port proofs. Every
// read node, and so its ID's place in the pool, returns within return_bound
// cycles of its AR. An orphan entry has no burst queued or in flight
// abort_bound cycles after it was marked or after its last burst that
// lg_fetch handed over since.
module lg_fetch_port_progress_sva #(
    parameter int Nodes = 256,
    parameter int NodeW = 8,
    parameter int InfoW = 27
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ar_load,
    input logic [          NodeW-1:0] free_node,
    input logic [          InfoW-1:0] load_info,
    input logic                       r_pop,
    input logic [          NodeW-1:0] r_node,
    input logic                       burst_take,
    input logic [    `LG_ENTRY_W-1:0] burst_entry,
    input logic                       bq_take,
    input logic [    `LG_ENTRY_W-1:0] bq_entry,
    input logic [`LG_NUM_ENTRIES-1:0] entry_orphan
);

  import lg_fetch_port_progress_pkg::*;

  localparam int Entries = `LG_NUM_ENTRIES;

  logic [Nodes-1:0] busy;
  logic [Nodes-1:0] node_row;
  logic [`LG_ENTRY_W-1:0] node_entry[Nodes];
  int node_age[Nodes];
  int queued[Entries];
  int flying[Entries];
  int since[Entries];
  logic [Entries-1:0] was_orphan;
  logic return_late;
  logic abort_late;

  // Nodes and the bursts of each entry, queued and in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      for (int e = 0; e < Entries; e++) begin
        queued[e] <= 0;
        flying[e] <= 0;
      end
    end else begin
      for (int n = 0; n < Nodes; n++) begin
        if (busy[n]) node_age[n] <= node_age[n] + 1;
      end
      for (int e = 0; e < Entries; e++) begin
        queued[e] <= queued[e] + int'(burst_take && int'(burst_entry) == e) - int'(bq_take && int'(bq_entry) == e);
        flying[e] <= flying[e] + int'(ar_load && !load_info[InfoW-1] && int'(load_info[InfoW-2-:`LG_ENTRY_W]) == e)
                     - int'(r_pop && busy[r_node] && node_row[r_node] && int'(node_entry[r_node]) == e);
      end
      if (r_pop) busy[r_node] <= 1'b0;
      if (ar_load) begin
        busy[free_node]       <= 1'b1;
        node_row[free_node]   <= !load_info[InfoW-1];
        node_entry[free_node] <= load_info[InfoW-2-:`LG_ENTRY_W];
        node_age[free_node]   <= 0;
      end
    end
  end

  // Orphan windows
  always @(posedge clk) begin
    if (!rst_n) begin
      was_orphan <= '0;
    end else begin
      was_orphan <= entry_orphan;
      for (int e = 0; e < Entries; e++) begin
        if (!was_orphan[e] || (burst_take && int'(burst_entry) == e)) since[e] <= 0;
        else since[e] <= since[e] + 1;
      end
    end
  end

  always_comb begin
    return_late = 1'b0;
    for (int n = 0; n < Nodes; n++) begin
      if (return_bound > 0 && busy[n] && node_age[n] >= return_bound) return_late = 1'b1;
    end
    abort_late = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (abort_bound > 0 && was_orphan[e] && entry_orphan[e] && since[e] >= abort_bound && (queued[e] != 0 || flying[e] != 0))
        abort_late = 1'b1;
    end
  end

  // Worst cases seen, for the test's report
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < Nodes; n++) begin
        if (busy[n] && node_age[n] + 1 > return_worst) return_worst = node_age[n] + 1;
      end
      for (int e = 0; e < Entries; e++) begin
        if (was_orphan[e] && entry_orphan[e] && (queued[e] != 0 || flying[e] != 0) && since[e] + 1 > abort_worst)
          abort_worst = since[e] + 1;
      end
    end
  end

  a_fetch_node_return :
  assert property (@(posedge clk) disable iff (!rst_n) !return_late);

  a_fetch_orphan_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_late);

endmodule

bind lg_fetch_port lg_fetch_port_progress_sva #(
    .Nodes(NUM_NODES),
    .NodeW(NODE_W),
    .InfoW(INFO_W)
) u_fetch_port_progress_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ar_load     (ar_load),
    .free_node   (free_node),
    .load_info   (load_info),
    .r_pop       (r_pop),
    .r_node      (r_node),
    .burst_take  (burst_valid && burst_ready),
    .burst_entry (burst_entry),
    .bq_take     (bq_valid && bq_ready),
    .bq_entry    (bq_entry),
    .entry_orphan(entry_orphan)
);
