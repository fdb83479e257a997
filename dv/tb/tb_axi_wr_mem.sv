// AXI4 write slave over the shared store, logging every beat
module tb_axi_wr_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp
);
  import tb_pkg::*;

  typedef struct {
    longint unsigned address;
    int length;
    int id;
    int number;
  } aw_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0] strb;
    bit last;
  } w_t;

  typedef struct {
    longint unsigned due;
    bit [1:0] resp;
    int number;
  } b_t;

  aw_t addresses[$];
  w_t beats[$];
  b_t responses[16][$];
  int bursts;
  int beat;
  bit [1:0] burst_resp;

  // In fair mode the oldest due response goes first, and AWREADY, WREADY
  // and the gaps between due responses are low for at most fair_stall cycles
  bit fair;
  int fair_stall;
  int aw_low;
  int w_low;
  int b_idle;

  initial begin
    fair = $test$plusargs("fair");
    if (!$value$plusargs("fair_stall=%d", fair_stall)) fair_stall = 2;
  end

  function automatic int choose();
    int best;
    int seen;
    best = -1;
    seen = 0;
    for (int id = 0; id < 16; id++) begin
      if (responses[id].size() != 0 && responses[id][0].due <= cycle) begin
        if (fair) begin
          if (best < 0 || responses[id][0].due < responses[best][0].due ||
              (responses[id][0].due == responses[best][0].due && responses[id][0].number < responses[best][0].number))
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
      addresses.delete();
      beats.delete();
      for (int id = 0; id < 16; id++) responses[id].delete();
      beat = 0;
      burst_resp = 2'b00;
      aw_low = 0;
      w_low = 0;
      b_idle = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      outstanding_writes = 0;
    end else begin
      if (awvalid && awready) begin
        aw_t a;
        a.address = awaddr;
        a.length  = int'(awlen) + 1;
        a.id      = int'(awid);
        a.number  = bursts++;
        addresses.push_back(a);
        outstanding_writes++;
        last_activity = cycle;
        $fdisplay(dump_fd, "A %0d %0d %0d %0h %0d", cycle, a.number, a.id, awaddr, a.length);
      end
      if (wvalid && wready) begin
        w_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        beats.push_back(w);
        last_activity = cycle;
      end

      // Apply beats once their address is known
      while (addresses.size() != 0 && beats.size() != 0) begin
        w_t w;
        longint unsigned address;
        bit [1:0] resp;
        w = beats.pop_front();
        address = (addresses[0].address & ~64'h3F) + 64'(64 * beat);
        resp = mem_resp(address, 1'b1);
        if (resp == 2'b00) mem_write_line(address, w.data, w.strb);
        if (burst_resp == 2'b00) burst_resp = resp;
        $fdisplay(dump_fd, "W %0d %0d %0d %0h %0h %0h", cycle, addresses[0].number, addresses[0].id,
                  address, w.strb, w.data);
        beat++;
        if (w.last != (beat == addresses[0].length))
          fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst to %0h", w.last, beat,
                         addresses[0].length, addresses[0].address));
        if (beat == addresses[0].length) begin
          b_t b;
          b.due    = cycle + longint'(pick(b_lat_min, b_lat_max));
          b.resp   = burst_resp;
          b.number = addresses[0].number;
          responses[addresses[0].id].push_back(b);
          void'(addresses.pop_front());
          beat = 0;
          burst_resp = 2'b00;
        end
      end

      // Response channel
      if (bvalid && bready) begin
        b_t b;
        b = responses[bid].pop_front();
        outstanding_writes--;
        last_activity = cycle;
        $fdisplay(dump_fd, "B %0d %0d %0d %0d", cycle, b.number, bid, b.resp);
      end
      if (!(bvalid && !bready)) begin
        int id;
        id = choose();
        if (id < 0 || (!(fair && b_idle >= fair_stall) && chance(b_gap))) begin
          bvalid <= 1'b0;
          b_idle = id < 0 ? 0 : b_idle + 1;
        end else begin
          b_idle = 0;
          bvalid <= 1'b1;
          bid <= 4'(id);
          bresp <= responses[id][0].resp;
        end
      end
      if ((fair && aw_low >= fair_stall) || !chance(aw_stall)) begin
        awready <= 1'b1;
        aw_low = 0;
      end else begin
        awready <= 1'b0;
        aw_low++;
      end
      if ((fair && w_low >= fair_stall) || !chance(w_stall)) begin
        wready <= 1'b1;
        w_low = 0;
      end else begin
        wready <= 1'b0;
        w_low++;
      end
    end
  end

endmodule
