// Shared memory store, knobs and log of the top-level testbench
package tb_pkg;

  // Memory store, one 64-byte line per key (address >> 6)
  bit [511:0] mem_lines[longint unsigned];

  // Generated regions: halfwords are a hash of their address
  longint unsigned func_lo[$];
  longint unsigned func_hi[$];
  int unsigned func_seed[$];

  // Error ranges (resp 2 SLVERR, 3 DECERR; kind bit 0 reads, bit 1 writes)
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  bit [1:0] err_resp[$];
  bit [1:0] err_kind[$];

  // Knobs, set by cfg lines of the script
  int rd_lat_min = 8;
  int rd_lat_max = 60;
  int rd_fixed = 0;
  int rd_fixed_lat = 200;
  int rd_early = 0;
  int ar_stall = 10;
  int r_gap = 10;
  int r_interleave = 1;
  int aw_stall = 10;
  int w_stall = 10;
  int b_gap = 10;
  int b_lat_min = 2;
  int b_lat_max = 30;
  int ar_log = 1;
  int sink_stall = 0;
  int sink_hold = 0;

  // Address watch for wait_ar
  longint unsigned watch_lo;
  longint unsigned watch_hi;
  int watch_hits;

  // Row-beat measurement
  longint unsigned meas_lo;
  longint unsigned meas_hi;
  int meas_on;
  longint unsigned meas_beats[2];
  longint unsigned meas_first;
  longint unsigned meas_last;

  // Read latency by address range, ahead of the global knobs
  longint unsigned lat_lo[$];
  longint unsigned lat_hi[$];
  int lat_min[$];
  int lat_max[$];

  // Positions with reads outstanding: key = first + (address - low) / grain
  longint unsigned busy_lo[$];
  longint unsigned busy_hi[$];
  longint unsigned busy_grain[$];
  longint unsigned busy_first[$];
  int busy_open[longint unsigned];
  int busy_on;
  int busy_max;

  // Reads of these ranges are logged
  longint unsigned log_lo[$];
  longint unsigned log_hi[$];

  longint unsigned cycle;
  longint unsigned last_activity;
  int outstanding_reads[2];
  int outstanding_writes;
  int dump_fd;
  int stop_request;
  int errors;

  function automatic int unsigned mix32(int unsigned value);
    int unsigned x;
    x = value * 32'h9E3779B1;
    x = x ^ (x >> 16);
    x = x * 32'h85EBCA6B;
    x = x ^ (x >> 13);
    x = x * 32'hC2B2AE35;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic bit [15:0] func_half(longint unsigned address, int unsigned seed);
    int unsigned x;
    bit [7:0] exponent;
    x = mix32(32'(address >> 1) ^ seed);
    exponent = 8'h79 + 8'((x >> 7) & 7);
    return {x[15], exponent, x[6:0]};
  endfunction

  function automatic bit [511:0] fresh_line(longint unsigned line);
    bit [511:0] data;
    data = '0;
    foreach (func_lo[i]) begin
      if (line >= func_lo[i] && line < func_hi[i]) begin
        for (int h = 0; h < 32; h++) data[16*h+:16] = func_half(line + 64'(2 * h), func_seed[i]);
        return data;
      end
    end
    return data;
  endfunction

  function automatic bit [511:0] mem_read_line(longint unsigned address);
    longint unsigned line;
    line = address & ~64'h3F;
    if (mem_lines.exists(line >> 6)) return mem_lines[line>>6];
    return fresh_line(line);
  endfunction

  function automatic void mem_write_line(longint unsigned address, bit [511:0] data,
                                         bit [63:0] strb);
    longint unsigned line;
    bit [511:0] old;
    line = address & ~64'h3F;
    old  = mem_read_line(line);
    for (int b = 0; b < 64; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    mem_lines[line>>6] = old;
  endfunction

  function automatic void mem_write_byte(longint unsigned address, bit [7:0] value);
    bit [511:0] data;
    bit [63:0] strb;
    data = '0;
    strb = '0;
    data[8*(address%64)+:8] = value;
    strb[address%64] = 1'b1;
    mem_write_line(address, data, strb);
  endfunction

  function automatic bit [1:0] mem_resp(longint unsigned address, bit is_write);
    longint unsigned line;
    line = address & ~64'h3F;
    foreach (err_lo[i]) begin
      if (err_kind[i][is_write] && line + 64 > err_lo[i] && line < err_hi[i]) return err_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (dump_fd != 0) $fdisplay(dump_fd, "X %0d %s", cycle, message);
  endfunction

  function automatic int read_latency(longint unsigned address);
    foreach (lat_lo[i]) if (address >= lat_lo[i] && address < lat_hi[i]) return pick(lat_min[i], lat_max[i]);
    return rd_fixed != 0 ? rd_fixed_lat : pick(rd_lat_min, rd_lat_max);
  endfunction

  function automatic void note_busy(longint unsigned address, int change);
    foreach (busy_lo[i]) begin
      if (address >= busy_lo[i] && address < busy_hi[i]) begin
        longint unsigned key;
        key = busy_first[i] + (address - busy_lo[i]) / busy_grain[i];
        if (!busy_open.exists(key)) busy_open[key] = 0;
        busy_open[key] += change;
        if (busy_open[key] <= 0) busy_open.delete(key);
        if (busy_on != 0 && busy_open.num() > busy_max) busy_max = busy_open.num();
        return;
      end
    end
  endfunction

  function automatic void note_read(longint unsigned address);
    if (address >= watch_lo && address < watch_hi) watch_hits++;
    foreach (log_lo[i]) begin
      if (address >= log_lo[i] && address < log_hi[i])
        $fdisplay(dump_fd, "F %0d %0d %0h", cycle, i, address);
    end
  endfunction

endpackage
