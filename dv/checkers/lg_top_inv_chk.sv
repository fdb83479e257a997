// Invariants seen at the engine's ports
module lg_top_inv_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rd0_arvalid,
    input logic         rd0_arready,
    input logic         rd0_rvalid,
    input logic         rd0_rready,
    input logic         rd0_rlast,
    input logic         rd1_arvalid,
    input logic         rd1_arready,
    input logic         rd1_rvalid,
    input logic         rd1_rready,
    input logic         rd1_rlast,
    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic         wvalid,
    input logic         wready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic         tvalid,
    input logic         tready,
    input logic         tlast,
    input logic [ 71:0] tuser
);

  // Every read burst is answered and every write burst gets its response
  int reads_open;
  int writes_open;

  // At most one record per (tag, bag): stream packets and error records
  bit ended[bit [63:0]];
  bit twice;
  bit [63:0] twice_key;

  // Write classes in AW order. W beats may be accepted ahead of their AW, so
  // they wait here until the class of their burst is known.
  int class_queue[$];
  logic [576:0] beat_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open = 0;
      writes_open = 0;
      ended.delete();
      class_queue.delete();
      beat_queue.delete();
      twice <= 1'b0;
    end else begin
      if (rd0_arvalid && rd0_arready) reads_open++;
      if (rd1_arvalid && rd1_arready) reads_open++;
      if (rd0_rvalid && rd0_rready && rd0_rlast) reads_open--;
      if (rd1_rvalid && rd1_rready && rd1_rlast) reads_open--;
      if (awvalid && awready) begin
        writes_open++;
        class_queue.push_back(int'(awid));
      end
      if (bvalid && bready) writes_open--;

      if (tvalid && tready && tlast) begin
        if (ended.exists(tuser[71:8])) begin
          twice <= 1'b1;
          twice_key = tuser[71:8];
        end
        ended[tuser[71:8]] = 1'b1;
      end

      if (wvalid && wready) beat_queue.push_back({wlast, wstrb, wdata});
      while (class_queue.size() != 0 && beat_queue.size() != 0) begin
        logic [576:0] beat;
        beat = beat_queue.pop_front();
        if (class_queue[0] == 1) begin
          for (int r = 0; r < 4; r++) begin
            if (&beat[512+16*r+:16]) begin
              bit [63:0] key;
              key = {beat[128*r+32+:32], beat[128*r+:32]};
              if (ended.exists(key)) begin
                twice <= 1'b1;
                twice_key = key;
              end
              ended[key] = 1'b1;
            end
          end
        end
        if (beat[576]) void'(class_queue.pop_front());
      end
    end
  end

  a_reads_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open >= 0)
  else $error("invariant: more read bursts answered than issued");

  a_writes_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open >= 0)
  else $error("invariant: more write responses than bursts");

  a_one_record_per_bag :
  assert property (@(posedge clk) disable iff (!rst_n) !twice)
  else $error("invariant: bag %0d of job %0h ended twice", twice_key[63:32], twice_key[31:0]);

  final begin
    if (reads_open != 0) $error("invariant: %0d read bursts unanswered at the end", reads_open);
    if (writes_open != 0) $error("invariant: %0d write bursts open at the end", writes_open);
  end

endmodule
