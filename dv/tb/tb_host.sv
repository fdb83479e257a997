// Host: AXI4-Lite master, firmware calls and the case script
module tb_host (
    input  logic        clk,
    output logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        irq,
    output logic        waiting
);
  import tb_pkg::*;

  // Register map
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegRetiredLo = 16'h0020;
  localparam logic [15:0] RegRetiredHi = 16'h0024;
  localparam logic [15:0] RegTblBaseLo = 16'h0100;
  localparam logic [15:0] RegTblBaseHi = 16'h0104;
  localparam logic [15:0] RegTblRowsLo = 16'h0108;
  localparam logic [15:0] RegTblRowsHi = 16'h010C;
  localparam logic [15:0] RegTblDim = 16'h0110;
  localparam logic [15:0] RegTblFmt = 16'h0114;
  localparam logic [15:0] RegTblStride = 16'h0118;
  localparam logic [15:0] RegTblGen = 16'h011C;
  localparam logic [15:0] RegInvFirst = 16'h0120;
  localparam logic [15:0] RegInvCountLo = 16'h0124;
  localparam logic [15:0] RegInvCountHi = 16'h0128;
  localparam logic [15:0] RegTblCmd = 16'h0130;
  localparam logic [15:0] RegTblCmdStat = 16'h0134;
  localparam logic [15:0] RegTblSel = 16'h0140;
  localparam logic [15:0] RegTblInfo = 16'h0144;
  localparam logic [15:0] QueueSqBaseLo = 16'h00;
  localparam logic [15:0] QueueSqBaseHi = 16'h04;
  localparam logic [15:0] QueueSqSize = 16'h08;
  localparam logic [15:0] QueueSqTail = 16'h0C;
  localparam logic [15:0] QueueSqHead = 16'h10;
  localparam logic [15:0] QueueCqBaseLo = 16'h14;
  localparam logic [15:0] QueueCqBaseHi = 16'h18;
  localparam logic [15:0] QueueCqSize = 16'h1C;
  localparam logic [15:0] QueueCqTail = 16'h20;
  localparam logic [15:0] QueueCqHead = 16'h24;
  localparam logic [15:0] QueueCmd = 16'h28;
  localparam logic [15:0] QueueStatus = 16'h2C;
  localparam logic [15:0] QueueWeight = 16'h30;

  // Ring shadows
  longint unsigned sq_base[16];
  int sq_log[16];
  int sq_tail[16];
  longint unsigned cq_base[16];
  int cq_log[16];
  int cq_head[16];
  int consumed[16];
  int timeout_cycles = 200000;

  // Long ring runs: doorbells come from the script, the head is read only
  // when the shadow says the ring may be full, and CQ_HEAD is written once
  // per drained group of records
  int ring_batch = 0;
  int sq_head_seen[16];

  // Register accesses without random delays, so that two runs of one script
  // keep the same timing
  int axil_quick = 0;

  // Register-port protection bits, random per access when axil_prot is set
  int axil_prot = 0;
  logic [2:0] aw_prot_value = '0;
  logic [2:0] ar_prot_value = '0;
  bit [7:0] aw_prot_seen;
  bit [7:0] ar_prot_seen;

  assign awprot = aw_prot_value;
  assign arprot = ar_prot_value;

  // A register port that stops answering ends the test at once
  task automatic stop_test(string message);
    fail(message);
    $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
    $fclose(dump_fd);
    $finish;
  endtask

  function automatic logic [15:0] queue_reg(int q, logic [15:0] offset);
    return 16'h1000 + 16'(q * 'h40) + offset;
  endfunction

  // AXI4-Lite transfers: inputs change after the falling edge and are
  // sampled one time unit before the rising edge
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strobe = 4'hF,
                            input bit quick = 1'b0);
    bit address_done;
    bit data_done;
    int address_delay;
    int data_delay;
    int spent;
    if (axil_quick != 0) quick = 1'b1;
    address_done  = 0;
    data_done     = 0;
    address_delay = (!quick && chance(30)) ? pick(1, 3) : 0;
    data_delay    = (!quick && chance(30)) ? pick(1, 3) : 0;
    spent         = 0;
    if (axil_prot != 0) begin
      aw_prot_value = 3'($urandom);
      aw_prot_seen[aw_prot_value] = 1'b1;
    end
    while (!(address_done && data_done)) begin
      bit address_hs;
      bit data_hs;
      if (++spent > 5000) stop_test($sformatf("register write %04h not accepted", address));
      if (!address_done && address_delay == 0) begin
        awvalid = 1'b1;
        awaddr  = address;
      end
      if (!data_done && data_delay == 0) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
      end
      if (address_delay > 0) address_delay--;
      if (data_delay > 0) data_delay--;
      #4;
      address_hs = awvalid && awready;
      data_hs = wvalid && wready;
      @(negedge clk);
      if (address_hs) begin
        awvalid = 1'b0;
        address_done = 1;
      end
      if (data_hs) begin
        wvalid = 1'b0;
        data_done = 1;
      end
    end
    if (!quick && chance(20)) repeat (pick(1, 4)) @(negedge clk);
    bready = 1'b1;
    spent  = 0;
    forever begin
      bit response_hs;
      if (++spent > 5000) stop_test($sformatf("register write %04h got no response", address));
      #4;
      response_hs = bvalid;
      resp = bresp;
      @(negedge clk);
      if (response_hs) break;
    end
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] resp, input bit address_taken = 1'b0,
                           input bit quick = 1'b0);
    int spent;
    if (axil_quick != 0) quick = 1'b1;
    if (axil_prot != 0 && !address_taken) begin
      ar_prot_value = 3'($urandom);
      ar_prot_seen[ar_prot_value] = 1'b1;
    end
    arvalid = !address_taken;
    araddr  = address;
    spent   = 0;
    while (!address_taken) begin
      bit address_hs;
      if (++spent > 5000) stop_test($sformatf("register read %04h not accepted", address));
      #4;
      address_hs = arready;
      @(negedge clk);
      if (address_hs) break;
    end
    arvalid = 1'b0;
    if (!quick && chance(20)) repeat (pick(1, 4)) @(negedge clk);
    rready = 1'b1;
    spent  = 0;
    forever begin
      bit data_hs;
      if (++spent > 5000) stop_test($sformatf("register read %04h got no data", address));
      #4;
      data_hs = rvalid;
      data = rdata;
      resp = rresp;
      @(negedge clk);
      if (data_hs) break;
    end
    rready = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(address, data, resp);
    if (resp != 2'b00) fail($sformatf("register write %04h = %08h answered %0d", address, data, resp));
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(address, data, resp);
    if (resp != 2'b00) fail($sformatf("register read %04h answered %0d", address, resp));
  endtask

  task automatic table_command(input int op, input int t, output int result);
    logic [31:0] status;
    int spent;
    reg_write(RegTblCmd, 32'((op << 8) | t));
    spent = 0;
    forever begin
      reg_read(RegTblCmdStat, status);
      if (status[0] == 1'b0) break;
      spent++;
      if (spent > timeout_cycles / 4) begin
        fail($sformatf("table command %0d on table %0d still pending", op, t));
        break;
      end
    end
    result = int'(status[7:4]);
    $fdisplay(dump_fd, "T %0d %0d %0d %0d %0d", cycle, op, t, result, status[13:8]);
  endtask

  // Firmware calls

  task automatic lg_table_define(input int t, input int gen, input longint unsigned base,
                                 input longint unsigned rows, input int dim, input int fmt,
                                 input int stride, input int cache, output int result);
    reg_write(RegTblBaseLo, base[31:0]);
    reg_write(RegTblBaseHi, base[63:32]);
    reg_write(RegTblRowsLo, rows[31:0]);
    reg_write(RegTblRowsHi, rows[63:32]);
    reg_write(RegTblDim, 32'(dim));
    reg_write(RegTblFmt, 32'(fmt | (cache << 8)));
    reg_write(RegTblStride, 32'(stride));
    reg_write(RegTblGen, 32'(gen));
    table_command(1, t, result);
  endtask

  task automatic lg_table_activate(input int t, input int gen, output int result);
    reg_write(RegTblGen, 32'(gen));
    table_command(2, t, result);
  endtask

  task automatic lg_invalidate(input int t, input int first, input longint unsigned count,
                               output int result);
    reg_write(RegInvFirst, 32'(first));
    reg_write(RegInvCountLo, count[31:0]);
    reg_write(RegInvCountHi, count[63:32]);
    table_command(3, t, result);
  endtask

  task automatic lg_queue_setup(input int q, input longint unsigned sq, input int sq_entries_log,
                                input longint unsigned cq, input int cq_entries_log);
    sq_base[q]  = sq;
    sq_log[q]   = sq_entries_log;
    sq_tail[q]  = 0;
    sq_head_seen[q] = 0;
    cq_base[q]  = cq;
    cq_log[q]   = cq_entries_log;
    cq_head[q]  = 0;
    consumed[q] = 0;
    reg_write(queue_reg(q, QueueSqBaseLo), sq[31:0]);
    reg_write(queue_reg(q, QueueSqBaseHi), sq[63:32]);
    reg_write(queue_reg(q, QueueSqSize), 32'(sq_entries_log));
    reg_write(queue_reg(q, QueueCqBaseLo), cq[31:0]);
    reg_write(queue_reg(q, QueueCqBaseHi), cq[63:32]);
    reg_write(queue_reg(q, QueueCqSize), 32'(cq_entries_log));
    reg_write(queue_reg(q, QueueCmd), 32'd1);
  endtask

  task automatic lg_submit(input int q, input int op, input int t, input int flags,
                           input int modes, input int tag, input longint pad, input int bags,
                           input int num_indices, input longint unsigned idx_base,
                           input longint unsigned off_base, input longint unsigned wgt_base,
                           input longint unsigned out_base, input int out_stride,
                           input longint unsigned err_base, input longint unsigned state_base,
                           input int lr, input int eps);
    bit [1023:0] d;
    longint unsigned slot;
    logic [31:0] head;
    int spent;

    // Wait for a free ring entry
    spent = 0;
    forever begin
      if (ring_batch != 0 && ((sq_tail[q] - sq_head_seen[q]) & 16'hFFFF) < (1 << sq_log[q])) break;
      reg_read(queue_reg(q, QueueSqHead), head);
      sq_head_seen[q] = int'(head[15:0]);
      if (((sq_tail[q] - int'(head[15:0])) & 16'hFFFF) < (1 << sq_log[q])) break;
      spent++;
      if (spent > timeout_cycles / 4) begin
        fail($sformatf("submission ring of queue %0d stays full", q));
        return;
      end
    end

    d = '0;
    d[7:0] = 8'(op);
    d[15:8] = 8'(t);
    d[23:16] = 8'(flags);
    d[31:24] = 8'(modes);
    d[63:32] = 32'(tag);
    d[127:64] = 64'(pad);
    d[159:128] = 32'(bags);
    d[191:160] = 32'(num_indices);
    d[255:192] = idx_base;
    d[319:256] = off_base;
    d[383:320] = wgt_base;
    d[447:384] = out_base;
    d[479:448] = 32'(out_stride);
    d[575:512] = err_base;
    d[639:576] = state_base;
    d[671:640] = 32'(lr);
    d[703:672] = 32'(eps);
    slot = sq_base[q] + 64'(128 * (sq_tail[q] % (1 << sq_log[q])));
    mem_write_line(slot, d[511:0], '1);
    mem_write_line(slot + 64, d[1023:512], '1);
    sq_tail[q] = (sq_tail[q] + 1) & 16'hFFFF;
    $fdisplay(dump_fd, "J %0d %0d %0h", cycle, q, tag);
    if (ring_batch == 0) reg_write(queue_reg(q, QueueSqTail), 32'(sq_tail[q]));
  endtask

  task automatic lg_doorbell(input int q);
    reg_write(queue_reg(q, QueueSqTail), 32'(sq_tail[q]));
  endtask

  task automatic lg_queue_pause(input int q);
    logic [31:0] status;
    int spent;
    reg_write(queue_reg(q, QueueCmd), 32'd2);
    spent = 0;
    forever begin
      reg_read(queue_reg(q, QueueStatus), status);
      if (status[4]) break;
      spent++;
      if (spent > timeout_cycles / 4) begin
        fail($sformatf("queue %0d never quiet after pause", q));
        break;
      end
    end
    $fdisplay(dump_fd, "Q %0d %0d pause %0h", cycle, q, status);
  endtask

  task automatic lg_queue_resume(input int q);
    reg_write(queue_reg(q, QueueCmd), 32'd1);
    $fdisplay(dump_fd, "Q %0d %0d resume 0", cycle, q);
  endtask

  task automatic lg_queue_drain(input int q);
    reg_write(queue_reg(q, QueueCmd), 32'd3);
    $fdisplay(dump_fd, "Q %0d %0d drain 0", cycle, q);
  endtask

  // Abort timing: from the cycle the Q_CMD write starts to the read that
  // shows ABORTED. The poll reads without random delays, so the figure is
  // late by at most one read.
  longint unsigned abort_start[16];
  bit abort_open[16];

  // Worst abort time since the last abort_report line
  longint unsigned abort_worst;

  // Reads and writes without random delays, for the abort figures. The
  // response of a status poll is not checked.
  task automatic fast_read(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] poll_resp;
    axil_read(address, data, poll_resp, 1'b0, 1'b1);
  endtask

  task automatic fast_write(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(address, data, resp, 4'hF, 1'b1);
    if (resp != 2'b00) fail($sformatf("register write %04h = %08h answered %0d", address, data, resp));
  endtask

  task automatic lg_queue_abort_start(input int q);
    bit others;
    others = 0;
    foreach (abort_open[i]) others |= abort_open[i];
    // Bit 19 is cleared first so that each abort shows its own interrupt
    if (!others) reg_write(RegIrqStatus, 32'h0008_0000);
    abort_start[q] = cycle;
    abort_open[q]  = 1;
    reg_write(queue_reg(q, QueueCmd), 32'd4);
    $fdisplay(dump_fd, "Q %0d %0d abort_start 0", cycle, q);
  endtask

  task automatic lg_queue_abort_wait(input int q);
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] tail;
    logic [31:0] irq_status;
    longint unsigned spent;
    if (!abort_open[q]) begin
      fail($sformatf("abort wait on queue %0d without an abort", q));
      return;
    end
    forever begin
      fast_read(queue_reg(q, QueueStatus), status);
      if (status[2:0] == 3'd6) break;
      spent = cycle - abort_start[q];
      if (spent > longint'(timeout_cycles) || stop_request != 0) begin
        fail($sformatf("queue %0d never ABORTED (state %0d after %0d cycles)", q, status[2:0],
                       spent));
        abort_open[q] = 0;
        return;
      end
    end
    spent = cycle - abort_start[q];
    abort_open[q] = 0;
    if (spent > abort_worst) abort_worst = spent;
    reg_read(queue_reg(q, QueueSqHead), head);
    reg_read(queue_reg(q, QueueCqTail), tail);
    reg_read(RegIrqStatus, irq_status);
    $fdisplay(dump_fd, "Q %0d %0d abort %0h", cycle, q, status);
    $fdisplay(dump_fd, "AB %0d %0d %0d %0h %0h %0h %0d", cycle, q, spent, status, head[15:0],
              tail[15:0], irq_status[19]);
  endtask

  task automatic lg_queue_abort(input int q);
    lg_queue_abort_start(q);
    lg_queue_abort_wait(q);
  endtask

  // Aborts of several queues (bit q of the mask) in back-to-back Q_CMD
  // writes without random gaps
  task automatic lg_queue_abort_burst(input int mask);
    bit others;
    others = 0;
    foreach (abort_open[i]) others |= abort_open[i];
    if (!others) reg_write(RegIrqStatus, 32'h0008_0000);
    for (int q = 0; q < 16; q++) begin
      if (mask[q]) begin
        abort_start[q] = cycle;
        abort_open[q]  = 1;
        fast_write(queue_reg(q, QueueCmd), 32'd4);
        $fdisplay(dump_fd, "Q %0d %0d abort_start 0", cycle, q);
      end
    end
  endtask

  // Polls every open abort in turn, so each figure is late by at most one
  // read per open abort
  task automatic lg_queue_abort_wait_all();
    logic [31:0] status[16];
    logic [31:0] head;
    logic [31:0] tail;
    logic [31:0] irq_status;
    longint unsigned spent[16];
    bit done[16];
    bit pending;
    foreach (done[q]) done[q] = !abort_open[q];
    pending = 1;
    while (pending) begin
      pending = 0;
      for (int q = 0; q < 16; q++) begin
        if (done[q]) continue;
        fast_read(queue_reg(q, QueueStatus), status[q]);
        spent[q] = cycle - abort_start[q];
        if (status[q][2:0] == 3'd6) begin
          done[q] = 1;
        end else if (spent[q] > longint'(timeout_cycles) || stop_request != 0) begin
          fail($sformatf("queue %0d never ABORTED (state %0d after %0d cycles)", q,
                         status[q][2:0], spent[q]));
          abort_open[q] = 0;
          done[q] = 1;
        end else begin
          pending = 1;
        end
      end
    end
    for (int q = 0; q < 16; q++) begin
      if (!abort_open[q]) continue;
      abort_open[q] = 0;
      if (spent[q] > abort_worst) abort_worst = spent[q];
      reg_read(queue_reg(q, QueueSqHead), head);
      reg_read(queue_reg(q, QueueCqTail), tail);
      reg_read(RegIrqStatus, irq_status);
      $fdisplay(dump_fd, "Q %0d %0d abort %0h", cycle, q, status[q]);
      $fdisplay(dump_fd, "AB %0d %0d %0d %0h %0h %0h %0d", cycle, q, spent[q], status[q],
                head[15:0], tail[15:0], irq_status[19]);
    end
  endtask

  task automatic lg_set_weight(input int q, input int w);
    reg_write(queue_reg(q, QueueWeight), 32'(w));
  endtask

  // Consume completion records until n have been taken from queue q
  task automatic lg_cq_consume(input int q, input int n, input int limit);
    logic [31:0] tail;
    longint unsigned start;
    start = cycle;
    while (consumed[q] < n && stop_request == 0) begin
      reg_read(queue_reg(q, QueueCqTail), tail);
      if (((int'(tail[15:0]) - cq_head[q]) & 16'hFFFF) > (1 << cq_log[q])) begin
        fail($sformatf("queue %0d: CQ_TAIL %0h runs more than the ring size ahead of CQ_HEAD %0h",
                       q, tail[15:0], cq_head[q]));
        stop_request = 1;
        break;
      end
      while (cq_head[q] != int'(tail[15:0])) begin
        longint unsigned address;
        bit [511:0] line;
        address = cq_base[q] + 64'(32 * (cq_head[q] % (1 << cq_log[q])));
        line = mem_read_line(address);
        $fdisplay(dump_fd, "C %0d %0d %0d %0h", cycle, q, cq_head[q],
                  line[256*((address/32)%2)+:256]);
        cq_head[q] = (cq_head[q] + 1) & 16'hFFFF;
        consumed[q]++;
        if (ring_batch == 0 || cq_head[q] == int'(tail[15:0]) || consumed[q] == n)
          reg_write(queue_reg(q, QueueCqHead), 32'(cq_head[q]));
        if (ring_batch != 0 && consumed[q] == n) break;
      end
      if (consumed[q] < n && cycle - start > longint'(limit)) begin
        fail($sformatf("queue %0d: %0d of %0d completion records after %0d cycles", q,
                       consumed[q], n, limit));
        break;
      end
    end
  endtask

  // Queue commands at a set offset from the AR of a job's descriptor. With
  // the descriptor's latency fixed and the engine otherwise quiet, admission
  // follows that AR by a fixed delay, so trials at consecutive offsets put
  // the command in every cycle around it. admit_delay, the AR-to-SQ_HEAD
  // delay that the first job measures, is late by up to one fast read.
  longint unsigned admit_ar_cycle;
  int admit_delay = -1;
  int admit_last_offset[5] = '{default: -100};
  bit admit_last_taken[5];
  int admit_edge[5] = '{default: -100};
  bit admit_edge_covered[5];

  task automatic admit_watch(input longint unsigned low, input longint unsigned high);
    watch_lo = low;
    watch_hi = high;
    watch_hits = 0;
    admit_ar_cycle = 0;
    fork
      begin
        longint unsigned give_up;
        give_up = cycle + 20000;
        while (watch_hits == 0 && cycle < give_up && stop_request == 0) @(negedge clk);
        if (watch_hits != 0) admit_ar_cycle = cycle;
      end
    join_none
  endtask

  task automatic admit_ring(input int q, input longint unsigned low, input longint unsigned high,
                            output bit seen);
    longint unsigned start;
    admit_watch(low, high);
    fast_write(queue_reg(q, QueueSqTail), 32'(sq_tail[q]));
    start = cycle;
    while (admit_ar_cycle == 0 && cycle - start < 20000 && stop_request == 0) @(negedge clk);
    seen = admit_ar_cycle != 0;
    if (!seen)
      fail($sformatf("queue %0d: no read of the descriptor at %0h after the doorbell", q, low));
  endtask

  task automatic admit_calibrate(input int q, input longint unsigned low,
                                 input longint unsigned high);
    logic [31:0] head_before;
    logic [31:0] head;
    bit seen;
    fast_read(queue_reg(q, QueueSqHead), head_before);
    admit_ring(q, low, high, seen);
    if (!seen) return;
    forever begin
      fast_read(queue_reg(q, QueueSqHead), head);
      if (head[15:0] != head_before[15:0]) break;
      if (cycle - admit_ar_cycle > 20000 || stop_request != 0) begin
        fail($sformatf("queue %0d: SQ_HEAD still %0h after the descriptor read", q, head[15:0]));
        return;
      end
    end
    admit_delay = int'(cycle - admit_ar_cycle);
    $fdisplay(dump_fd, "M admit_delay %0d", admit_delay);
  endtask

  task automatic admit_command(input int q, input int command, input int offset,
                               input longint unsigned low, input longint unsigned high);
    logic [31:0] head_before;
    logic [31:0] tail_before;
    logic [31:0] head_after;
    logic [31:0] head_final;
    logic [31:0] tail_after;
    logic [31:0] status;
    logic [31:0] engine_status;
    longint unsigned target;
    longint unsigned taken;
    bit others;
    bit seen;
    bit admitted;
    int at;
    at = admit_delay + offset;
    if (admit_delay < 0 || at < 0) begin
      fail("queue command after admission without a calibrated admission delay");
      return;
    end
    fast_read(queue_reg(q, QueueSqHead), head_before);
    fast_read(queue_reg(q, QueueCqTail), tail_before);
    if (command == 4) begin
      others = 0;
      foreach (abort_open[i]) others |= abort_open[i];
      if (!others) fast_write(RegIrqStatus, 32'h0008_0000);
    end

    // Doorbell, descriptor AR, then the command at its offset
    admit_ring(q, low, high, seen);
    if (!seen) return;
    target = admit_ar_cycle + longint'(at);
    if (cycle > target) begin
      fail($sformatf("queue %0d: offset %0d already passed when the command could start", q,
                     offset));
      return;
    end
    while (cycle < target) @(negedge clk);
    taken = cycle;
    if (command == 4) begin
      abort_start[q] = cycle;
      abort_open[q]  = 1;
    end
    fast_write(queue_reg(q, QueueCmd), 32'(command));
    fast_read(queue_reg(q, QueueSqHead), head_after);
    fast_read(queue_reg(q, QueueStatus), status);
    fast_read(RegStatus, engine_status);
    admitted = head_after[15:0] != head_before[15:0];
    $fdisplay(dump_fd, "K %0d admit_q%0d_cmd%0d_at%0d_%0s", taken, q, command, offset,
              admitted ? "admitted" : "waiting");

    // Admission edge: not admitted at offset k - 1 and admitted at k, then
    // admitted again at k + 1, covers the cycle right after admission
    // whichever of the two wins a tie
    if (offset == admit_last_offset[command] + 1) begin
      if (admit_last_taken[command] && !admitted)
        fail($sformatf("queue %0d: job admitted before a command at offset %0d but not at %0d",
                       q, offset - 1, offset));
      if (!admit_last_taken[command] && admitted) admit_edge[command] = offset;
      if (admitted && offset == admit_edge[command] + 1) admit_edge_covered[command] = 1;
    end
    admit_last_offset[command] = offset;
    admit_last_taken[command]  = admitted;

    if (admitted && status[6:5] == 2'b00)
      fail($sformatf("queue %0d: Q_STATUS %0h shows no busy job slot right after an admission", q,
                     status));
    if (admitted && engine_status[1])
      fail($sformatf("STATUS.IDLE set right after an admission on queue %0d", q));

    if (command == 3) begin
      forever begin
        if (status[2:0] == 3'd0) break;
        if (cycle - taken > longint'(timeout_cycles) || stop_request != 0) begin
          fail($sformatf("queue %0d never IDLE after DRAIN (state %0d)", q, status[2:0]));
          return;
        end
        fast_read(queue_reg(q, QueueStatus), status);
      end
      fast_read(queue_reg(q, QueueCqTail), tail_after);
      fast_read(queue_reg(q, QueueSqHead), head_final);
      if (admitted && tail_after[15:0] == tail_before[15:0])
        fail($sformatf({"queue %0d IDLE (Q_STATUS %0h) %0d cycles after a DRAIN at offset %0d, ",
                        "while the job admitted before it has no completion record"}, q, status,
                       cycle - taken, offset));
      if (!admitted && head_final[15:0] != head_before[15:0])
        fail($sformatf("queue %0d admitted a job after DRAIN was taken", q));
      $fdisplay(dump_fd, "Q %0d %0d drain 0", cycle, q);
    end else begin
      logic [511:0] line;
      longint unsigned address;
      $fdisplay(dump_fd, "Q %0d %0d abort_start 0", taken, q);
      lg_queue_abort_wait(q);
      fast_read(queue_reg(q, QueueSqHead), head_final);
      fast_read(queue_reg(q, QueueCqTail), tail_after);
      fast_read(queue_reg(q, QueueStatus), status);
      if (head_final[15:0] != head_after[15:0])
        fail($sformatf("queue %0d admitted a job after ABORT was taken", q));
      if (status[6:5] != 2'b00)
        fail($sformatf("queue %0d ABORTED with a job slot busy (Q_STATUS %0h)", q, status));
      if (admitted) begin
        address = cq_base[q] + 64'(32 * (tail_before[15:0] % (1 << cq_log[q])));
        line = mem_read_line(address);
        if (tail_after[15:0] != 16'(tail_before[15:0] + 1))
          fail($sformatf("queue %0d ABORTED with CQ_TAIL %0h, expected %0h for the admitted job",
                         q, tail_after[15:0], 16'(tail_before[15:0] + 1)));
        else if (line[256*((address/32)%2)+32+:8] != 8'd3)
          fail($sformatf("queue %0d: job admitted right before ABORT completed with status %0d", q,
                         line[256*((address/32)%2)+32+:8]));
      end else if (tail_after[15:0] != tail_before[15:0]) begin
        fail($sformatf("queue %0d: completion record for a job that ABORT kept out", q));
      end
    end
  endtask

  task automatic admit_report();
    if (admit_last_offset[3] != -100)
      $fdisplay(dump_fd, "M drain_edge_covered %0d", admit_edge_covered[3]);
    if (admit_last_offset[4] != -100)
      $fdisplay(dump_fd, "M abort_edge_covered %0d", admit_edge_covered[4]);
  endtask

  // Script

  int fd;
  string case_dir;
  string line;
  string command;
  logic [63:0] arg[20];

  task automatic load_memory(string path);
    int mem_fd;
    longint unsigned address;
    longint unsigned high;
    bit [511:0] data;
    int value;
    int kind_value;
    mem_fd = $fopen(path, "r");
    if (mem_fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, mem_fd) != 0) begin
      if (line.len() < 2) continue;
      if (line[0] == "L") begin
        void'($sscanf(line, "L %h %h", address, data));
        mem_lines[address>>6] = data;
      end else if (line[0] == "F") begin
        void'($sscanf(line, "F %h %h %h", address, high, value));
        func_lo.push_back(address);
        func_hi.push_back(high);
        func_seed.push_back(value);
      end else if (line[0] == "E") begin
        void'($sscanf(line, "E %h %h %h %h", address, high, value, kind_value));
        err_lo.push_back(address);
        err_hi.push_back(high);
        err_resp.push_back(2'(value));
        err_kind.push_back(2'(kind_value));
      end
    end
    $fclose(mem_fd);
  endtask

  task automatic set_knob(string name, int value);
    case (name)
      "rd_lat_min": rd_lat_min = value;
      "rd_lat_max": rd_lat_max = value;
      "rd_fixed": rd_fixed = value;
      "rd_fixed_lat": rd_fixed_lat = value;
      "rd_early": rd_early = value;
      "ar_stall": ar_stall = value;
      "r_gap": r_gap = value;
      "r_interleave": r_interleave = value;
      "aw_stall": aw_stall = value;
      "w_stall": w_stall = value;
      "b_gap": b_gap = value;
      "b_lat_min": b_lat_min = value;
      "b_lat_max": b_lat_max = value;
      "sink_stall": sink_stall = value;
      "sink_hold": sink_hold = value;
      "ar_log": ar_log = value;
      "timeout": timeout_cycles = value;
      "ring_batch": ring_batch = value;
      "axil_prot": axil_prot = value;
      "axil_quick": axil_quick = value;
      "max_cycles": tb_top.max_cycles = longint'(value);
      default: fail($sformatf("unknown knob %s", name));
    endcase
  endtask

  task automatic do_reset(int cycles);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    repeat (cycles) @(negedge clk);
    for (int q = 0; q < 16; q++) begin
      sq_tail[q]  = 0;
      sq_head_seen[q] = 0;
      cq_head[q]  = 0;
      consumed[q] = 0;
      abort_open[q] = 0;
    end
    $fdisplay(dump_fd, "K %0d reset", cycle);
    rst_n = 1'b1;
  endtask

  // Read in the first cycle after reset: ARREADY must be high at that edge
  task automatic reset_access(int cycles, logic [15:0] address, logic [31:0] expected);
    logic [31:0] data;
    logic [1:0] resp;
    bit ready_at_first_edge;
    do_reset(cycles);
    arvalid = 1'b1;
    araddr  = address;
    #4;
    ready_at_first_edge = arready;
    @(negedge clk);
    if (!ready_at_first_edge) fail("AXI4-Lite read not accepted in the first cycle after reset");
    axil_read(address, data, resp, ready_at_first_edge);
    if (data != expected || resp != 2'b00)
      fail($sformatf("first read after reset of %04h gave %08h (%0d), expected %08h", address,
                     data, resp, expected));
  endtask

  // Write in the first cycle after reset, with an optional read in the same
  // cycle: AWREADY, WREADY and ARREADY must all be high at that edge
  task automatic reset_write(int cycles, logic [15:0] address, logic [31:0] data,
                             logic [1:0] expected, bit with_read, logic [15:0] read_address,
                             logic [31:0] read_expected);
    logic [31:0] read_data;
    logic [1:0] resp;
    bit address_done;
    bit data_done;
    bit read_done;
    bit first;
    int spent;
    do_reset(cycles);
    if (axil_prot != 0) begin
      aw_prot_value = 3'($urandom);
      ar_prot_value = 3'($urandom);
      aw_prot_seen[aw_prot_value] = 1'b1;
      ar_prot_seen[ar_prot_value] = 1'b1;
    end
    awvalid = 1'b1;
    awaddr = address;
    wvalid = 1'b1;
    wdata = data;
    wstrb = 4'hF;
    arvalid = with_read;
    araddr = read_address;
    address_done = 0;
    data_done = 0;
    read_done = !with_read;
    first = 1;
    spent = 0;
    while (!(address_done && data_done && read_done)) begin
      bit address_hs;
      bit data_hs;
      bit read_hs;
      if (++spent > 5000) stop_test($sformatf("first write %04h after reset not accepted", address));
      #4;
      address_hs = awvalid && awready;
      data_hs = wvalid && wready;
      read_hs = arvalid && arready;
      if (first) begin
        if (!address_hs || !data_hs)
          fail($sformatf("write %04h not accepted in the first cycle after reset (AWREADY %0d WREADY %0d)",
                         address, address_hs, data_hs));
        if (with_read && !read_hs)
          fail($sformatf("read %04h beside the first write not accepted in the first cycle after reset",
                         read_address));
        $fdisplay(dump_fd, "FW %0d %0h %0d %0d %0d", cycle, address, address_hs, data_hs, read_hs);
        first = 0;
      end
      @(negedge clk);
      if (address_hs) begin
        awvalid = 1'b0;
        address_done = 1;
      end
      if (data_hs) begin
        wvalid = 1'b0;
        data_done = 1;
      end
      if (read_hs) begin
        arvalid = 1'b0;
        read_done = 1;
      end
    end

    // Write response
    bready = 1'b1;
    spent  = 0;
    forever begin
      bit response_hs;
      if (++spent > 5000) stop_test($sformatf("first write %04h after reset got no response", address));
      #4;
      response_hs = bvalid;
      resp = bresp;
      @(negedge clk);
      if (response_hs) break;
    end
    bready = 1'b0;
    if (resp != expected)
      fail($sformatf("first write after reset of %04h = %08h answered %0d, expected %0d", address,
                     data, resp, expected));
    if (with_read) begin
      axil_read(read_address, read_data, resp, 1'b1);
      if (read_data != read_expected || resp != 2'b00)
        fail($sformatf("read of %04h beside the first write gave %08h (%0d), expected %08h",
                       read_address, read_data, resp, read_expected));
    end
  endtask

  // Two TBL_CMD writes back to back. The IRQ_STATUS read after the second
  // write tells whether the first command was still pending when it came.
  task automatic tbl_cmd_overlap(logic [31:0] first_command, logic [31:0] second_command,
                                 int second_table);
    logic [1:0] first_resp;
    logic [1:0] second_resp;
    logic [31:0] status_after;
    logic [31:0] irq_after;
    logic [31:0] status_final;
    logic [31:0] info;
    int spent;
    reg_write(RegIrqStatus, 32'h0002_0000);
    axil_write(RegTblCmd, first_command, first_resp, 4'hF, 1'b1);
    axil_write(RegTblCmd, second_command, second_resp, 4'hF, 1'b1);
    fast_read(RegTblCmdStat, status_after);
    fast_read(RegIrqStatus, irq_after);
    spent = 0;
    forever begin
      fast_read(RegTblCmdStat, status_final);
      if (status_final[0] == 1'b0) break;
      if (++spent > timeout_cycles / 4) begin
        fail($sformatf("table command %08h still pending", second_command));
        break;
      end
    end
    reg_write(RegTblSel, 32'(second_table));
    reg_read(RegTblInfo, info);
    $fdisplay(dump_fd, "TO %0d %0h %0h %0d %0d %0h %0h %0h %0h", cycle, first_command,
              second_command, first_resp, second_resp, status_after, irq_after, status_final,
              info);
  endtask

  // DEFINE written again and again while the target slot still has jobs,
  // until it is taken. RETIRED and IRQ_STATUS are read once it is.
  task automatic define_spin(int t, int gen, longint unsigned base, longint unsigned rows,
                             int dim, int fmt, int stride, int cache, int tries);
    logic [31:0] status;
    logic [31:0] retired_lo;
    logic [31:0] retired_hi;
    logic [31:0] irq_status;
    int busy;
    int spent;
    reg_write(RegTblBaseLo, base[31:0]);
    reg_write(RegTblBaseHi, base[63:32]);
    reg_write(RegTblRowsLo, rows[31:0]);
    reg_write(RegTblRowsHi, rows[63:32]);
    reg_write(RegTblDim, 32'(dim));
    reg_write(RegTblFmt, 32'(fmt | (cache << 8)));
    reg_write(RegTblStride, 32'(stride));
    reg_write(RegTblGen, 32'(gen));
    busy = 0;
    forever begin
      fast_write(RegTblCmd, 32'((1 << 8) | t));
      spent = 0;
      forever begin
        fast_read(RegTblCmdStat, status);
        if (status[0] == 1'b0) break;
        if (++spent > timeout_cycles / 4) begin
          fail($sformatf("DEFINE of table %0d still pending", t));
          break;
        end
      end
      if (status[7:4] != 4'd1 || busy >= tries || stop_request != 0) break;
      busy++;
    end
    fast_read(RegRetiredLo, retired_lo);
    fast_read(RegRetiredHi, retired_hi);
    fast_read(RegIrqStatus, irq_status);
    $fdisplay(dump_fd, "DS %0d %0d %0d %0d %0d %0h %0h %0h", cycle, t, busy, status[7:4],
              status[13:8], retired_lo, retired_hi, irq_status);
  endtask

  task automatic wait_status(logic [15:0] address, logic [31:0] mask, logic [31:0] value,
                             int limit, string what);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(address, data);
      if ((data & mask) == value || stop_request != 0) break;
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("%s: register %04h reads %08h after %0d cycles", what, address, data,
                       limit));
        break;
      end
    end
  endtask

  task automatic diagnose();
    logic [31:0] data;
    reg_read(RegStatus, data);
    $fdisplay(dump_fd, "G %0d STATUS %0h", cycle, data);
    for (int q = 0; q < 16; q++) begin
      logic [31:0] status;
      logic [31:0] head;
      logic [31:0] tail;
      reg_read(queue_reg(q, QueueStatus), status);
      reg_read(queue_reg(q, QueueSqHead), head);
      reg_read(queue_reg(q, QueueCqTail), tail);
      if (status != 0 || head != 0 || tail != 0 || sq_tail[q] != 0)
        $fdisplay(dump_fd, "G %0d queue %0d Q_STATUS %0h SQ_TAIL %0h SQ_HEAD %0h CQ_TAIL %0h", cycle,
                  q, status, sq_tail[q], head, tail);
    end
    $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
  endtask

  task automatic finish_test();
    longint unsigned start;
    logic [31:0] data;
    start = cycle;
    foreach (abort_open[q]) if (abort_open[q]) fail($sformatf("abort of queue %0d never waited for", q));
    while ((outstanding_reads[0] != 0 || outstanding_reads[1] != 0 || outstanding_writes != 0)
           && cycle - start < 20000)
      @(negedge clk);
    if (outstanding_reads[0] != 0 || outstanding_reads[1] != 0)
      fail($sformatf("reads still unanswered at the end: %0d and %0d", outstanding_reads[0],
                     outstanding_reads[1]));
    if (outstanding_writes != 0)
      fail($sformatf("%0d writes still open at the end", outstanding_writes));
    wait_status(RegStatus, 32'h2, 32'h2, 20000, "engine idle at the end");
    // A job's stream packets may still leave after its completion record, so
    // the port must have been quiet for a while before the test ends
    begin
      int quiet;
      quiet = 0;
      start = cycle;
      while (quiet < 64 && cycle - start < 100000) begin
        @(negedge clk);
        quiet = tb_top.m_axis_tvalid ? 0 : quiet + 1;
      end
      if (quiet < 64) fail("stream port still busy at the end");
    end
    for (int q = 0; q < 16; q++) begin
      logic [31:0] head;
      logic [31:0] tail;
      logic [31:0] status;
      reg_read(queue_reg(q, QueueSqHead), head);
      reg_read(queue_reg(q, QueueCqTail), tail);
      reg_read(queue_reg(q, QueueStatus), status);
      $fdisplay(dump_fd, "E %0d %0d %0h %0h %0h", cycle, q, head, tail, status);
    end
    reg_read(RegIrqStatus, data);
    $fdisplay(dump_fd, "I %0d %0h %0d", cycle, data, irq);
    if (axil_prot != 0) begin
      $fdisplay(dump_fd, "M awprot_values %0d", $countones(aw_prot_seen));
      $fdisplay(dump_fd, "M arprot_values %0d", $countones(ar_prot_seen));
    end

    // Every tracker entry, chunk, read node, ID and staging block is back
    begin
      string faults;
      faults = tb_top.u_dut.u_pool_chk.idle_faults();
      if (faults != "") fail({"pool not idle at the end: ", faults});
    end
    $fdisplay(dump_fd, "DONE %0d %0d", cycle, errors);
  endtask

  task automatic run_script(string path);
    int result;
    int lineno;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    lineno = 0;
    while ($fgets(line, fd) != 0) begin
      lineno++;
      if (stop_request != 0) begin
        diagnose();
        $fclose(fd);
        return;
      end
      if (line.len() < 2 || line[0] == "#") continue;
      for (int i = 0; i < 20; i++) arg[i] = '0;
      void'($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                    command, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5], arg[6], arg[7],
                    arg[8], arg[9], arg[10], arg[11], arg[12], arg[13], arg[14], arg[15],
                    arg[16], arg[17], arg[18], arg[19]));
      case (command)
        "cfg": begin
          string name;
          int value;
          void'($sscanf(line, "cfg %s %d", name, value));
          set_knob(name, value);
        end
        "reset": do_reset(int'(arg[0]));
        "reset_access": reset_access(int'(arg[0]), arg[1][15:0], arg[2][31:0]);
        "reset_write":
        reset_write(int'(arg[0]), arg[1][15:0], arg[2][31:0], arg[3][1:0], arg[4][0], arg[5][15:0],
                    arg[6][31:0]);
        "tbl_cmd_overlap": tbl_cmd_overlap(arg[0][31:0], arg[1][31:0], int'(arg[2]));
        "define_spin":
        define_spin(int'(arg[0]), int'(arg[1]), arg[2], arg[3], int'(arg[4]), int'(arg[5]),
                    int'(arg[6]), int'(arg[7]), int'(arg[8]));
        "doorbell": lg_doorbell(int'(arg[0]));
        "wait_init": wait_status(RegStatus, 32'h1, 32'h1, int'(arg[0]), "INIT_DONE");
        "wait_idle": begin
          waiting = 1'b1;
          wait_status(RegStatus, 32'h2, 32'h2, int'(arg[0]), "STATUS.IDLE");
          waiting = 1'b0;
        end
        "poll": begin
          waiting = 1'b1;
          wait_status(arg[0][15:0], arg[1][31:0], arg[2][31:0], int'(arg[3]), "poll");
          waiting = 1'b0;
        end
        "write": begin
          logic [1:0] resp;
          axil_write(arg[0][15:0], arg[1][31:0], resp);
          $fdisplay(dump_fd, "WR %0d %0h %0h %0d", cycle, arg[0][15:0], arg[1][31:0], resp);
        end
        "read": begin
          logic [31:0] data;
          logic [1:0] resp;
          axil_read(arg[0][15:0], data, resp);
          $fdisplay(dump_fd, "R %0d %0h %0h %0d", cycle, arg[0][15:0], data, resp);
        end
        "delay": repeat (int'(arg[0])) @(negedge clk);
        "expect_write": begin
          logic [1:0] resp;
          axil_write(arg[0][15:0], arg[1][31:0], resp, arg[3][3:0]);
          if (resp != arg[2][1:0])
            fail($sformatf("write %04h = %08h strobe %h answered %0d, expected %0d",
                           arg[0][15:0], arg[1][31:0], arg[3][3:0], resp, arg[2][1:0]));
        end
        "expect_read": begin
          logic [31:0] data;
          logic [1:0] resp;
          axil_read(arg[0][15:0], data, resp);
          if ((data & arg[1][31:0]) != arg[2][31:0] || resp != arg[3][1:0])
            fail($sformatf("read %04h gave %08h (%0d), expected %08h under mask %08h (%0d)",
                           arg[0][15:0], data, resp, arg[2][31:0], arg[1][31:0], arg[3][1:0]));
        end
        "expect_irq": begin
          @(negedge clk);
          if (irq != arg[0][0]) fail($sformatf("irq is %0d, expected %0d", irq, arg[0][0]));
        end
        "expect_line": begin
          bit [511:0] want;
          void'($sscanf(line, "expect_line %h %h", arg[0], want));
          if (mem_read_line(arg[0]) != want)
            fail($sformatf("memory model line %0h differs from the case: %0h", arg[0],
                           mem_read_line(arg[0])));
        end
        "poke_line": begin
          bit [511:0] data;
          void'($sscanf(line, "poke_line %h %h", arg[0], data));
          mem_write_line(arg[0], data, '1);
          $fdisplay(dump_fd, "K %0d poke", cycle);
        end
        "mark": begin
          string name;
          void'($sscanf(line, "mark %s", name));
          $fdisplay(dump_fd, "K %0d %s", cycle, name);
        end
        "queue": lg_queue_setup(int'(arg[0]), arg[1], int'(arg[2]), arg[3], int'(arg[4]));
        "lg_table_define":
        lg_table_define(int'(arg[0]), int'(arg[1]), arg[2], arg[3], int'(arg[4]), int'(arg[5]),
                        int'(arg[6]), int'(arg[7]), result);
        "lg_table_activate": lg_table_activate(int'(arg[0]), int'(arg[1]), result);
        "lg_invalidate": lg_invalidate(int'(arg[0]), int'(arg[1]), arg[2], result);
        "lg_submit":
        lg_submit(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]), int'(arg[4]),
                  int'(arg[5]), longint'(arg[6]), int'(arg[7]), int'(arg[8]), arg[9], arg[10],
                  arg[11], arg[12], int'(arg[13]), arg[14], arg[15], int'(arg[16]),
                  int'(arg[17]));
        "lg_queue_pause": lg_queue_pause(int'(arg[0]));
        "lg_queue_resume": lg_queue_resume(int'(arg[0]));
        "lg_queue_drain": lg_queue_drain(int'(arg[0]));
        "lg_queue_abort": lg_queue_abort(int'(arg[0]));
        "lg_queue_abort_start": lg_queue_abort_start(int'(arg[0]));
        "lg_queue_abort_wait": lg_queue_abort_wait(int'(arg[0]));
        "lg_queue_abort_burst": lg_queue_abort_burst(int'(arg[0]));
        "lg_queue_abort_wait_all": lg_queue_abort_wait_all();
        "abort_report": begin
          string name;
          void'($sscanf(line, "abort_report %s", name));
          $fdisplay(dump_fd, "M %s %0d", name, abort_worst);
          abort_worst = 0;
        end
        "admit_calibrate": admit_calibrate(int'(arg[0]), arg[1], arg[2]);
        "admit_command":
        admit_command(int'(arg[0]), int'(arg[1]), int'(arg[2]), arg[3], arg[4]);
        "admit_report": admit_report();
        "reads_done": begin
          if (busy_open.exists(arg[0]))
            fail($sformatf("%0d reads of range %0h..%0h still open", busy_open[arg[0]], arg[1],
                           arg[2]));
        end
        "lg_set_weight": lg_set_weight(int'(arg[0]), int'(arg[1]));
        "wait_cq": begin
          waiting = 1'b1;
          lg_cq_consume(int'(arg[0]), int'(arg[1]), int'(arg[2]));
          waiting = 1'b0;
        end
        "wait_ar": begin
          longint unsigned start;
          start = cycle;
          watch_lo = arg[0];
          watch_hi = arg[1];
          watch_hits = 0;
          while (watch_hits == 0 && cycle - start < arg[2] && stop_request == 0) @(negedge clk);
          if (watch_hits == 0) fail($sformatf("no read of %0h..%0h", arg[0], arg[1]));
          $fdisplay(dump_fd, "K %0d read_seen", cycle);
        end
        "meas_range": begin
          meas_lo = arg[0];
          meas_hi = arg[1];
        end
        "meas_start": begin
          meas_on = 1;
          meas_beats[0] = 0;
          meas_beats[1] = 0;
          meas_first = 0;
          meas_last = 0;
        end
        "meas_stop": begin
          longint unsigned span;
          meas_on = 0;
          span = meas_last - meas_first + 1;
          $fdisplay(dump_fd, "M row_beats %0d", meas_beats[0] + meas_beats[1]);
          $fdisplay(dump_fd, "M row_cycles %0d", span);
        end
        "cq_skip": begin
          int q;
          q = int'(arg[0]);
          cq_head[q] = (cq_head[q] + int'(arg[1])) & 16'hFFFF;
          consumed[q] += int'(arg[1]);
          reg_write(queue_reg(q, QueueCqHead), 32'(cq_head[q]));
        end
        "clear_errors": begin
          err_lo.delete();
          err_hi.delete();
          err_resp.delete();
          err_kind.delete();
        end
        "lat_range": begin
          lat_lo.push_back(arg[0]);
          lat_hi.push_back(arg[1]);
          lat_min.push_back(int'(arg[2]));
          lat_max.push_back(int'(arg[3]));
        end
        "busy_range": begin
          busy_lo.push_back(arg[0]);
          busy_hi.push_back(arg[1]);
          busy_grain.push_back(arg[2]);
          busy_first.push_back(arg[3]);
        end
        "busy_start": begin
          busy_on  = 1;
          busy_max = busy_open.num();
        end
        "busy_stop": begin
          busy_on = 0;
          $fdisplay(dump_fd, "M busy_positions %0d", busy_max);
        end
        "log_range": begin
          log_lo.push_back(arg[0]);
          log_hi.push_back(arg[1]);
        end
        "end": begin
          finish_test();
          $fclose(fd);
          return;
        end
        default: fail($sformatf("script line %0d: unknown command %s", lineno, command));
      endcase
    end
    fail("script ended without an end command");
  endtask

  initial begin
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    waiting = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    dump_fd = $fopen({case_dir, "/dump.txt"}, "w");
    load_memory({case_dir, "/mem.txt"});
    @(negedge clk);
    run_script({case_dir, "/script.txt"});
    $fclose(dump_fd);
    dump_fd = 0;
    $finish;
  end

endmodule
