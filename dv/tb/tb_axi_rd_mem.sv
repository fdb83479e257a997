// AXI4 read slave over the shared store
module tb_axi_rd_mem #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  5:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [  5:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);
  import tb_pkg::*;

  typedef struct {
    longint unsigned address;
    int length;
    int beat;
    longint unsigned due;
    longint unsigned serial;
  } burst_t;

  burst_t pending[64][$];

  // With rd_early set, a burst's data is taken from the store at AR
  bit [511:0] early[longint unsigned];
  longint unsigned serial;
  int current;
  int count;

  // Fair mode
  bit fair;
  int fair_stall;
  int ar_low;
  int r_idle;

  initial begin
    fair = $test$plusargs("fair");
    if (!$value$plusargs("fair_stall=%d", fair_stall)) fair_stall = 2;
  end

  function automatic int choose();
    int best;
    int seen;
    best = -1;
    seen = 0;
    if (r_interleave == 0 && current >= 0) return current;
    for (int id = 0; id < 64; id++) begin
      if (pending[id].size() != 0 && pending[id][0].due <= cycle) begin
        if (rd_fixed != 0 || fair) begin
          if (best < 0 || pending[id][0].due < pending[best][0].due ||
              (pending[id][0].due == pending[best][0].due && pending[id][0].serial < pending[best][0].serial))
            best = id;
        end else begin
          seen++;
          if ($urandom_range(32'(seen - 1)) == 0) best = id;
        end
      end
    end
    return best;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 64; id++) pending[id].delete();
      busy_open.delete();
      early.delete();
      serial = 0;
      current = -1;
      count = 0;
      ar_low = 0;
      r_idle = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      outstanding_reads[PORT] = 0;
    end else begin
      // Address channel
      if (arvalid && arready) begin
        burst_t b;
        int latency;
        latency   = read_latency(araddr);
        b.address = araddr & ~64'h3F;
        b.length  = int'(arlen) + 1;
        b.beat    = 0;
        b.due     = cycle + longint'(latency) - 1;
        b.serial  = serial++;
        if (rd_early != 0)
          for (int beat = 0; beat < b.length; beat++)
            early[b.serial*256+64'(beat)] = mem_read_line(b.address + 64'(64 * beat));
        pending[arid].push_back(b);
        count++;
        outstanding_reads[PORT]++;
        last_activity = cycle;
        note_read(araddr);
        note_busy(b.address, 1);
        if (ar_log != 0) $fdisplay(dump_fd, "Y %0d %0d %0d %0h %0d", cycle, PORT, arid, araddr, b.length);
        if (araddr >= meas_lo && araddr < meas_hi && meas_on != 0 && meas_first == 0)
          meas_first = cycle;
      end

      // Data channel
      if (rvalid && rready) begin
        last_activity = cycle;
        if (pending[rid][0].address >= meas_lo && pending[rid][0].address < meas_hi &&
            meas_on != 0) begin
          meas_beats[PORT]++;
          meas_last = cycle;
        end
        pending[rid][0].beat++;
        if (pending[rid][0].beat == pending[rid][0].length) begin
          note_busy(pending[rid][0].address, -1);
          void'(pending[rid].pop_front());
          count--;
          outstanding_reads[PORT]--;
          current = -1;
        end
      end
      if (!(rvalid && !rready)) begin
        int id;
        id = choose();
        if (id < 0 || (rd_fixed == 0 && !(fair && r_idle >= fair_stall) && chance(r_gap))) begin
          rvalid <= 1'b0;
          r_idle = id < 0 ? 0 : r_idle + 1;
        end else begin
          longint unsigned beat_address;
          r_idle = 0;
          beat_address = pending[id][0].address + 64'(64 * pending[id][0].beat);
          rvalid <= 1'b1;
          rid <= 6'(id);
          if (rd_early != 0 && early.exists(pending[id][0].serial * 256 + 64'(pending[id][0].beat))) begin
            rdata <= early[pending[id][0].serial*256+64'(pending[id][0].beat)];
            early.delete(pending[id][0].serial * 256 + 64'(pending[id][0].beat));
          end else begin
            rdata <= mem_read_line(beat_address);
          end
          rresp <= mem_resp(beat_address, 1'b0);
          rlast <= pending[id][0].beat + 1 == pending[id][0].length;
          current = pending[id][0].beat + 1 == pending[id][0].length ? -1 : id;
        end
      end

      // In fair mode ARREADY and the gaps between R beats of a due burst
      // last at most fair_stall cycles
      if (rd_fixed != 0 || (fair && ar_low >= fair_stall) || !chance(ar_stall)) begin
        arready <= 1'b1;
        ar_low = 0;
      end else begin
        arready <= 1'b0;
        ar_low++;
      end
    end
  end

endmodule
