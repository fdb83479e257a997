// Test cases of the register unit testbench, included into tb_regs

typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
} rw_reg_t;

rw_reg_t global_rw[$] = '{
    '{`LG_REG_IRQ_ENABLE, 32'h000F_FFFF, 32'h0},
    '{`LG_REG_TBL_BASE_LO, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_TBL_BASE_HI, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_TBL_ROWS_LO, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_TBL_ROWS_HI, 32'h0000_0001, 32'h0},
    '{`LG_REG_TBL_DIM, 32'h0000_07FF, 32'h0},
    '{`LG_REG_TBL_FMT, 32'h0000_0107, 32'h0},
    '{`LG_REG_TBL_STRIDE, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_TBL_GEN, 32'h0000_FFFF, 32'h0},
    '{`LG_REG_INV_FIRST, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_INV_COUNT_LO, 32'hFFFF_FFFF, 32'h0},
    '{`LG_REG_INV_COUNT_HI, 32'h0000_0001, 32'h0},
    '{`LG_REG_TBL_SEL, 32'h0000_003F, 32'h0}
};

// Queue registers that hold what the host writes, in an IDLE queue
rw_reg_t queue_rw[$] = '{
    '{Q_SQ_BASE_LO, 32'hFFFF_FF80, 32'h0},
    '{Q_SQ_BASE_HI, 32'hFFFF_FFFF, 32'h0},
    '{Q_SQ_SIZE, 32'h0000_000F, 32'h0},
    '{Q_SQ_TAIL, 32'h0000_FFFF, 32'h0},
    '{Q_CQ_BASE_LO, 32'hFFFF_FFE0, 32'h0},
    '{Q_CQ_BASE_HI, 32'hFFFF_FFFF, 32'h0},
    '{Q_CQ_SIZE, 32'h0000_000F, 32'h0},
    '{Q_CQ_HEAD, 32'h0000_FFFF, 32'h0},
    '{Q_WEIGHT, 32'h0000_000F, 32'h1}
};

logic [15:0] global_ro[$] = '{
    `LG_REG_ID, `LG_REG_CAPS, `LG_REG_STATUS, `LG_REG_TBL_CMD_STAT, `LG_REG_TBL_INFO,
    `LG_REG_TBL_REFCNT, `LG_REG_TBL_GENS
};

logic [15:0] queue_ro[$] = '{Q_SQ_HEAD, Q_CQ_TAIL, Q_STATUS};

logic [15:0] unmapped[$] = '{
    16'h000C, 16'h0018, 16'h001C, 16'h0028, 16'h0030, 16'h00FC, 16'h012C, 16'h0138,
    16'h013C, 16'h0150, 16'h0200, 16'h0FFC, 16'h1034, 16'h1038, 16'h103C, 16'h13F4,
    16'h1400, 16'h2000, 16'h8000, 16'hFFFC, 16'h0002, 16'h0101, 16'h1001, 16'h1033
};

function automatic logic [31:0] caps_expected();
    logic [31:0] value;
    value = {8'd8, 8'd64, 8'd16, 8'd0};
    value[0] = (`LG_HAS_CACHE != 0);
    value[1] = (`LG_HAS_UPDATE != 0) && upd_present;
    return value;
endfunction

function automatic logic [31:0] status_expected();
    return {30'd0, (q_job_busy == '0), trk_init_done && fetch_init_done};
endfunction

function automatic logic cmd_legal(input int state, input int op);
    case (op)
        1: return state inside {0, 2, 3, 4, 6};
        2: return state == 1;
        3: return state inside {1, 2};
        4: return state inside {1, 2, 3, 4};
        default: return 1'b0;
    endcase
endfunction

// ----------------------------------------------------------------------

task automatic case_reset_values();
    begin_case("reset values of every register");
    rd_expect(`LG_REG_ID, 32'h4C47_5231);
    rd_expect(`LG_REG_CAPS, caps_expected());
    rd_expect(`LG_REG_STATUS, 32'h3);
    rd_expect(`LG_REG_IRQ_STATUS, 32'h0);
    rd_expect(`LG_REG_RETIRED_LO, 32'h0);
    rd_expect(`LG_REG_RETIRED_HI, 32'h0);
    rd_expect(`LG_REG_TBL_CMD, 32'h0);
    rd_expect(`LG_REG_TBL_CMD_STAT, 32'h0);
    rd_expect(`LG_REG_TBL_INFO, 32'h0);
    rd_expect(`LG_REG_TBL_REFCNT, 32'h0);
    rd_expect(`LG_REG_TBL_GENS, 32'h0);
    foreach (global_rw[i]) rd_expect(global_rw[i].addr, global_rw[i].reset);
    for (int q = 0; q < NQ; q++) begin
        foreach (queue_rw[i]) rd_expect(qreg(q, queue_rw[i].addr), queue_rw[i].reset);
        rd_expect(qreg(q, Q_SQ_HEAD), 32'h0);
        rd_expect(qreg(q, Q_CQ_TAIL), 32'h0);
        rd_expect(qreg(q, Q_CMD), 32'h0);
        rd_expect(qreg(q, Q_STATUS), 32'h0);
        check(q_cfg[q*`LG_QCFG_W+`LG_QCFG_WEIGHT+:4] == 4'd1, "q_cfg weight after reset");
    end
    for (int t = 0; t < NT; t++) begin
        wr(`LG_REG_TBL_SEL, 32'(t));
        rd_expect(`LG_REG_TBL_INFO, 32'h0);
        rd_expect(`LG_REG_TBL_REFCNT, 32'h0);
        rd_expect(`LG_REG_TBL_GENS, 32'h0);
    end
    wr(`LG_REG_TBL_SEL, 32'h0);
    check(irq == 1'b0, "irq after reset");
    end_case();
endtask

task automatic case_first_cycle(input int reset_cycles);
    begin_case($sformatf("access in the first cycle after a %0d-cycle reset", reset_cycles));
    rst_n <= 1'b0;
    drive_idle();
    repeat (reset_cycles) @(posedge clk);
    rst_n   <= 1'b1;
    awvalid <= 1'b1;
    awaddr  <= `LG_REG_IRQ_ENABLE;
    wvalid  <= 1'b1;
    wdata   <= 32'h0001_0005;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= `LG_REG_ID;
    @(posedge clk);
    check(awready && wready && arready, "ready in the first cycle after reset");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    fork
        begin
            while (!(bvalid && bready)) @(posedge clk);
            check(bresp == OKAY, "first write response");
        end
        begin
            while (!(rvalid && rready)) @(posedge clk);
            check(rresp == OKAY && rdata == 32'h4C47_5231, "first read");
        end
    join
    @(posedge clk);
    rd_expect(`LG_REG_IRQ_ENABLE, 32'h0001_0005);
    wr(`LG_REG_IRQ_ENABLE, 32'h0);
    end_case();
endtask

task automatic case_rw_registers();
    logic [31:0] value;
    begin_case("read and write of every RW register");
    foreach (global_rw[i]) begin
        wr(global_rw[i].addr, 32'hFFFF_FFFF);
        rd_expect(global_rw[i].addr, global_rw[i].mask);
        value = $urandom;
        wr(global_rw[i].addr, value);
        rd_expect(global_rw[i].addr, value & global_rw[i].mask);
        wr(global_rw[i].addr, global_rw[i].reset);
        rd_expect(global_rw[i].addr, global_rw[i].reset);
    end
    for (int q = 0; q < NQ; q++) begin
        foreach (queue_rw[i]) begin
            wr(qreg(q, queue_rw[i].addr), 32'hFFFF_FFFF);
            rd_expect(qreg(q, queue_rw[i].addr), queue_rw[i].mask);
            do value = $urandom; while ((value & queue_rw[i].mask) == 0);
            wr(qreg(q, queue_rw[i].addr), value);
            rd_expect(qreg(q, queue_rw[i].addr), value & queue_rw[i].mask);
        end
    end
    end_case();
endtask

task automatic case_queue_cfg_port();
    logic [63:0] sq_base;
    logic [63:0] cq_base;
    logic [15:0] tail;
    logic [15:0] head;
    logic [3:0]  weight;
    logic [3:0]  sq_size;
    logic [3:0]  cq_size;
    logic [`LG_QCFG_W-1:0] cfg;
    begin_case("queue configuration reaches q_cfg");
    for (int q = 0; q < NQ; q++) begin
        sq_base = {32'($urandom), 32'($urandom)};
        cq_base = {32'($urandom), 32'($urandom)};
        sq_size = 4'($urandom);
        cq_size = 4'($urandom);
        tail    = 16'($urandom);
        head    = 16'($urandom);
        weight  = 4'($urandom_range(1, 15));
        wr(qreg(q, Q_SQ_BASE_LO), sq_base[31:0]);
        wr(qreg(q, Q_SQ_BASE_HI), sq_base[63:32]);
        wr(qreg(q, Q_SQ_SIZE), 32'(sq_size));
        wr(qreg(q, Q_SQ_TAIL), 32'(tail));
        wr(qreg(q, Q_CQ_BASE_LO), cq_base[31:0]);
        wr(qreg(q, Q_CQ_BASE_HI), cq_base[63:32]);
        wr(qreg(q, Q_CQ_SIZE), 32'(cq_size));
        wr(qreg(q, Q_CQ_HEAD), 32'(head));
        wr(qreg(q, Q_WEIGHT), 32'(weight));
        cfg = q_cfg[q*`LG_QCFG_W+:`LG_QCFG_W];
        check(cfg[`LG_QCFG_SQ_BASE+:64] == {sq_base[63:7], 7'd0}, "q_cfg SQ base");
        check(cfg[`LG_QCFG_CQ_BASE+:64] == {cq_base[63:5], 5'd0}, "q_cfg CQ base");
        check(cfg[`LG_QCFG_SQ_LOG2+:5] == {1'b0, sq_size}, "q_cfg SQ size");
        check(cfg[`LG_QCFG_CQ_LOG2+:5] == {1'b0, cq_size}, "q_cfg CQ size");
        check(cfg[`LG_QCFG_SQ_TAIL+:16] == tail, "q_cfg SQ tail");
        check(cfg[`LG_QCFG_CQ_HEAD+:16] == head, "q_cfg CQ head");
        check(cfg[`LG_QCFG_WEIGHT+:4] == weight, "q_cfg weight");
    end
    end_case();
endtask

task automatic case_read_only();
    logic [31:0] earlier;
    logic [31:0] later;
    begin_case("writes to read-only registers answer SLVERR and change nothing");
    qcmd_log.delete();
    sq_reset_log.delete();
    cq_reset_log.delete();
    foreach (global_ro[i]) begin
        rd(global_ro[i], earlier);
        wr(global_ro[i], ~earlier, SLVERR);
        rd(global_ro[i], later);
        check(later == earlier, $sformatf("0x%04h changed by a write", global_ro[i]));
    end
    q_sq_head[5*16+:16] <= 16'h1234;
    q_cq_tail[5*16+:16] <= 16'hABCD;
    foreach (queue_ro[i]) begin
        rd(qreg(5, queue_ro[i]), earlier);
        wr(qreg(5, queue_ro[i]), ~earlier, SLVERR);
        rd(qreg(5, queue_ro[i]), later);
        check(later == earlier, $sformatf("queue register 0x%02h changed by a write", queue_ro[i]));
    end
    rd_expect(qreg(5, Q_SQ_HEAD), 32'h1234);
    rd_expect(qreg(5, Q_CQ_TAIL), 32'hABCD);
    check(qcmd_log.size() == 0 && sq_reset_log.size() == 0 && cq_reset_log.size() == 0,
          "no queue side effect");
    end_case();
endtask

task automatic case_write_only();
    begin_case("reads of write-only registers return zero with OKAY");
    rd_expect(`LG_REG_TBL_CMD, 32'h0);
    for (int q = 0; q < NQ; q++) rd_expect(qreg(q, Q_CMD), 32'h0);
    end_case();
endtask

task automatic case_unmapped();
    logic [31:0] snapshot[$];
    logic [31:0] value;
    logic [31:0] queue_value;
    begin_case("unmapped offsets answer SLVERR, reads return zero");
    qcmd_log.delete();
    foreach (global_rw[i]) begin
        rd(global_rw[i].addr, value);
        snapshot.push_back(value);
    end
    rd(qreg(0, Q_SQ_BASE_LO), queue_value);
    foreach (unmapped[i]) begin
        rd_expect(unmapped[i], 32'h0, SLVERR);
        wr(unmapped[i], 32'hFFFF_FFFF, SLVERR);
    end
    foreach (global_rw[i]) rd_expect(global_rw[i].addr, snapshot[i]);
    rd_expect(qreg(0, Q_SQ_BASE_LO), queue_value);
    check(qcmd_log.size() == 0, "no queue command from an unmapped write");
    end_case();
endtask

task automatic case_strobes();
    logic [1:0] resp;
    logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE, 4'hC};
    begin_case("partial write strobes answer SLVERR and change nothing");
    wr(`LG_REG_TBL_STRIDE, 32'h1111_1111);
    wr(qreg(2, Q_WEIGHT), 32'h3);
    foreach (strobes[i]) begin
        axil_write(`LG_REG_TBL_STRIDE, 32'hFFFF_FFFF, strobes[i], resp);
        check(resp == SLVERR, $sformatf("strobe %h response %0d", strobes[i], resp));
        axil_write(qreg(2, Q_WEIGHT), 32'h7, strobes[i], resp);
        check(resp == SLVERR, $sformatf("strobe %h response %0d", strobes[i], resp));
        axil_write(qreg(2, Q_CMD), 32'h1, strobes[i], resp);
        check(resp == SLVERR, $sformatf("strobe %h response %0d", strobes[i], resp));
        axil_write(`LG_REG_TBL_CMD, 32'h0000_0301, strobes[i], resp);
        check(resp == SLVERR, $sformatf("strobe %h response %0d", strobes[i], resp));
    end
    rd_expect(`LG_REG_TBL_STRIDE, 32'h1111_1111);
    rd_expect(qreg(2, Q_WEIGHT), 32'h3);
    rd_expect(`LG_REG_TBL_CMD_STAT, 32'h0);
    check(qcmd_log.size() == 0, "no queue command from a partial write");
    check(inv_log.size() == 0 && cinv_log.size() == 0, "no table command from a partial write");
    wr(`LG_REG_TBL_STRIDE, 32'h0);
    end_case();
endtask

task automatic case_queue_commands();
    int queues[3] = '{0, 6, 15};
    begin_case("Q_CMD legality in every state");
    foreach (queues[k]) begin
        for (int state = 0; state <= 6; state++) begin
            state_of[queues[k]] <= 3'(state);
            for (int op = 0; op < 8; op++) begin
                qcmd_log.delete();
                wr(qreg(queues[k], Q_CMD), 32'(op) | 32'hFFFF_FFF8,
                   cmd_legal(state, op) ? OKAY : SLVERR);
                if (cmd_legal(state, op)) begin
                    check(qcmd_log.size() == 1, $sformatf("state %0d op %0d not forwarded", state, op));
                    if (qcmd_log.size() == 1) begin
                        check(qcmd_log[0].queue == queues[k] && qcmd_log[0].op == op,
                              "forwarded command fields");
                    end
                end else begin
                    check(qcmd_log.size() == 0, $sformatf("state %0d op %0d forwarded", state, op));
                end
            end
        end
        state_of[queues[k]] <= `LG_QS_IDLE;
    end
    end_case();
endtask

task automatic case_ring_by_state();
    logic [15:0] ring[6] = '{Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_SQ_SIZE, Q_CQ_BASE_LO, Q_CQ_BASE_HI, Q_CQ_SIZE};
    logic [31:0] mask[6] = '{32'hFFFF_FF80, 32'hFFFF_FFFF, 32'hF, 32'hFFFF_FFE0, 32'hFFFF_FFFF, 32'hF};
    logic [31:0] value;
    logic [31:0] expect_value;
    bit          open;
    int          q;
    begin_case("ring registers writable only in IDLE, ERROR and ABORTED");
    q = 9;
    for (int state = 0; state <= 6; state++) begin
        state_of[q] <= 3'(state);
        open = 3'(state) inside {`LG_QS_IDLE, `LG_QS_ERROR, `LG_QS_ABORTED};
        foreach (ring[i]) begin
            rd(qreg(q, ring[i]), expect_value);
            value = $urandom;
            wr(qreg(q, ring[i]), value, open ? OKAY : SLVERR);
            if (open) expect_value = value & mask[i];
            rd_expect(qreg(q, ring[i]), expect_value);
        end
        // Doorbell, consumer index and weight are open in every state
        value = $urandom;
        wr(qreg(q, Q_SQ_TAIL), value);
        rd_expect(qreg(q, Q_SQ_TAIL), value & 32'hFFFF);
        value = $urandom;
        wr(qreg(q, Q_CQ_HEAD), value);
        rd_expect(qreg(q, Q_CQ_HEAD), value & 32'hFFFF);
        value = $urandom_range(1, 15);
        wr(qreg(q, Q_WEIGHT), value);
        rd_expect(qreg(q, Q_WEIGHT), value);
    end
    state_of[q] <= `LG_QS_IDLE;
    end_case();
endtask

task automatic case_size_resets();
    begin_case("SQ_SIZE and CQ_SIZE writes clear the ring indices");
    for (int q = 0; q < NQ; q++) begin
        wr(qreg(q, Q_SQ_TAIL), 32'h0000_0077 + q);
        wr(qreg(q, Q_CQ_HEAD), 32'h0000_0055 + q);
    end
    sq_reset_log.delete();
    cq_reset_log.delete();
    state_of[4] <= `LG_QS_ERROR;
    wr(qreg(4, Q_SQ_SIZE), 32'h5);
    check(sq_reset_log.size() == 1 && sq_reset_log[0] == 4, "q_sq_reset pulse for queue 4");
    check(cq_reset_log.size() == 0, "no q_cq_reset");
    rd_expect(qreg(4, Q_SQ_TAIL), 32'h0);
    rd_expect(qreg(4, Q_CQ_HEAD), 32'h55 + 4);
    state_of[11] <= `LG_QS_ABORTED;
    wr(qreg(11, Q_CQ_SIZE), 32'h3);
    check(cq_reset_log.size() == 1 && cq_reset_log[0] == 11, "q_cq_reset pulse for queue 11");
    rd_expect(qreg(11, Q_CQ_HEAD), 32'h0);
    rd_expect(qreg(11, Q_SQ_TAIL), 32'h77 + 11);
    // A refused size write clears nothing
    state_of[7] <= `LG_QS_RUNNING;
    wr(qreg(7, Q_SQ_SIZE), 32'h2, SLVERR);
    wr(qreg(7, Q_CQ_SIZE), 32'h2, SLVERR);
    rd_expect(qreg(7, Q_SQ_TAIL), 32'h77 + 7);
    rd_expect(qreg(7, Q_CQ_HEAD), 32'h55 + 7);
    check(sq_reset_log.size() == 1 && cq_reset_log.size() == 1, "no reset pulse when refused");
    for (int q = 0; q < NQ; q++) begin
        if (q != 4 && q != 11) begin
            rd_expect(qreg(q, Q_SQ_TAIL), 32'h77 + q);
        end
    end
    state_of[4]  <= `LG_QS_IDLE;
    state_of[7]  <= `LG_QS_IDLE;
    state_of[11] <= `LG_QS_IDLE;
    end_case();
endtask

task automatic case_weight();
    begin_case("Q_WEIGHT refuses zero");
    wr(qreg(3, Q_WEIGHT), 32'h9);
    wr(qreg(3, Q_WEIGHT), 32'h0, SLVERR);
    rd_expect(qreg(3, Q_WEIGHT), 32'h9);
    check(q_cfg[3*`LG_QCFG_W+`LG_QCFG_WEIGHT+:4] == 4'd9, "q_cfg weight kept");
    wr(qreg(3, Q_WEIGHT), 32'h1);
    rd_expect(qreg(3, Q_WEIGHT), 32'h1);
    end_case();
endtask

task automatic case_status_inputs();
    logic [31:0] value;
    int          q;
    begin_case("status registers follow the queue and init inputs");
    rd_expect(`LG_REG_STATUS, 32'h3);
    trk_init_done = 1'b0;
    rd_expect(`LG_REG_STATUS, 32'h2);
    trk_init_done   = 1'b1;
    fetch_init_done = 1'b0;
    rd_expect(`LG_REG_STATUS, 32'h2);
    fetch_init_done = 1'b1;
    for (int k = 0; k < 40; k++) begin
        q = $urandom_range(NQ - 1);
        state_of[q]                 <= 3'($urandom_range(6));
        q_quiet[q]                  <= 1'($urandom);
        q_job_busy[2*q+:2]          <= 2'($urandom);
        q_err_cause[q*8+:8]         <= 8'($urandom_range(2));
        q_sq_head[q*16+:16]         <= 16'($urandom);
        q_cq_tail[q*16+:16]         <= 16'($urandom);
        @(posedge clk);
        rd(qreg(q, Q_STATUS), value);
        check(value == {16'd0, q_err_cause[q*8+:8], 1'b0, q_job_busy[2*q+1], q_job_busy[2*q],
                        q_quiet[q], 1'b0, state_of[q]},
              $sformatf("Q_STATUS of queue %0d = 0x%08h", q, value));
        rd_expect(qreg(q, Q_SQ_HEAD), {16'd0, q_sq_head[q*16+:16]});
        rd_expect(qreg(q, Q_CQ_TAIL), {16'd0, q_cq_tail[q*16+:16]});
        rd_expect(`LG_REG_STATUS, status_expected());
    end
    q_job_busy <= '0;
    q_quiet    <= '0;
    for (int k = 0; k < NQ; k++) state_of[k] <= `LG_QS_IDLE;
    @(posedge clk);
    rd_expect(`LG_REG_STATUS, 32'h3);
    upd_present = 1'b0;
    rd_expect(`LG_REG_CAPS, caps_expected());
    upd_present = 1'b1;
    rd_expect(`LG_REG_CAPS, caps_expected());
    end_case();
endtask

task automatic case_interrupts();
    logic [31:0] value;
    int          q;
    begin_case("interrupt status, enable, W1C and irq timing");
    clear_irq();
    wr(`LG_REG_IRQ_ENABLE, 32'h0);
    // Completion bits per queue and the queue error bit
    for (int k = 0; k < 6; k++) begin
        q = $urandom_range(NQ - 1);
        q_comp_pulse[q] <= 1'b1;
        @(posedge clk);
        q_comp_pulse[q] <= 1'b0;
        rd(`LG_REG_IRQ_STATUS, value);
        check(value[q], $sformatf("completion bit %0d", q));
        wr(`LG_REG_IRQ_STATUS, 32'(1 << q));
        rd_expect(`LG_REG_IRQ_STATUS, 32'h0);
    end
    q_err_pulse <= 1'b1;
    @(posedge clk);
    q_err_pulse <= 1'b0;
    rd_expect(`LG_REG_IRQ_STATUS, 32'h1_0000);
    check(irq == 1'b0, "irq masked");
    // Enable gates the level
    wr(`LG_REG_IRQ_ENABLE, 32'h0_FFFF);
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "irq with the set bit disabled");
    wr(`LG_REG_IRQ_ENABLE, 32'h1_0000);
    repeat (2) @(posedge clk);
    check(irq == 1'b1, "irq with the set bit enabled");
    // Writing zero leaves the bits, writing one clears them
    wr(`LG_REG_IRQ_STATUS, 32'h0);
    rd_expect(`LG_REG_IRQ_STATUS, 32'h1_0000);
    wr(`LG_REG_IRQ_STATUS, 32'hFFF0_0000);
    rd_expect(`LG_REG_IRQ_STATUS, 32'h1_0000);
    wr(`LG_REG_IRQ_STATUS, 32'h1_0000);
    rd_expect(`LG_REG_IRQ_STATUS, 32'h0);
    repeat (2) @(posedge clk);
    check(irq == 1'b0, "irq after clear");
    // irq rises one cycle after the status bit
    wr(`LG_REG_IRQ_ENABLE, 32'h0_0100);
    q_comp_pulse[8] <= 1'b1;
    @(posedge clk);
    q_comp_pulse[8] <= 1'b0;
    @(posedge clk);
    check(u_regs.irq_status_reg[8] == 1'b1 && irq == 1'b0, "status set, irq not yet");
    @(posedge clk);
    check(irq == 1'b1, "irq one cycle after the status");
    // Several sources in one cycle
    q_comp_pulse <= 16'hA5A5;
    q_err_pulse  <= 1'b1;
    @(posedge clk);
    q_comp_pulse <= '0;
    q_err_pulse  <= 1'b0;
    rd_expect(`LG_REG_IRQ_STATUS, 32'h1_A5A5);
    wr(`LG_REG_IRQ_STATUS, 32'h0_A400);
    rd_expect(`LG_REG_IRQ_STATUS, 32'h1_01A5);
    clear_irq();
    wr(`LG_REG_IRQ_ENABLE, 32'h0);
    end_case();
endtask

// ----------------------------------------------------------------------
// Table commands

task automatic case_define_fields();
    tdesc_t d;
    tdesc_t cases[$];
    logic [31:0] info;
    logic [31:0] unused_refcnt;
    logic [31:0] unused_gens;
    int          earlier;
    begin_case("DEFINE field checks (directed)");
    // Each rule at and past its limit
    d = good_desc(`LG_FMT_FP32, 1);
    d.dim = 11'd128;
    d.stride = 32'd512;
    d.base = 64'h10_0000;
    d.rows = 33'd1;
    cases.push_back(d);
    d.rows = 33'd0;
    cases.push_back(d);
    d.rows = 33'h1_0000_0000;
    cases.push_back(d);
    d.rows = 33'h1_0000_0001;
    cases.push_back(d);
    d.rows = 33'h1_FFFF_FFFF;
    cases.push_back(d);
    d.rows = 33'd1000;
    for (int dim = 0; dim <= 12; dim++) begin
        d.dim = 11'(dim);
        cases.push_back(d);
    end
    d.dim = 11'd1020;
    d.stride = 32'd4096;
    cases.push_back(d);
    d.dim = 11'd1024;
    cases.push_back(d);
    d.dim = 11'd1028;
    d.stride = 32'd8192;
    cases.push_back(d);
    d.dim = 11'd2044;
    cases.push_back(d);
    d.dim = 11'd128;
    d.stride = 32'd512;
    for (int fmt = 0; fmt < 8; fmt++) begin
        d.fmt = 3'(fmt);
        cases.push_back(d);
    end
    // Stride at and one step under the row size, alignment of base and stride
    for (int fmt = 0; fmt < 6; fmt++) begin
        d.fmt = 3'(fmt);
        d.dim = 11'd36;
        d.base = 64'h8_4000_0000;
        d.stride = 32'(row_size(d));
        cases.push_back(d);
        d.stride = 32'(row_size(d) - align_of(d));
        cases.push_back(d);
        d.stride = 32'(row_size(d) - 1);
        cases.push_back(d);
        for (int off = 1; off < 4; off++) begin
            d.stride = 32'(row_size(d) + 4);
            d.base = 64'h8_4000_0000 + 64'(off);
            cases.push_back(d);
            d.base = 64'h8_4000_0000;
            d.stride = 32'(row_size(d) + 4 + off);
            cases.push_back(d);
        end
    end
    // Table 60 is never activated, so its pending slot is always slot 1
    foreach (cases[i]) begin
        earlier = inv_log.size();
        d = cases[i];
        d.gen = 16'(i);
        define_table(60, d, desc_valid(d) ? `LG_TR_OK : `LG_TR_INVALID);
        if (desc_valid(d)) begin
            check(inv_log.size() == earlier + 1, "invalidation of the defined slot");
        end else begin
            check(inv_log.size() == earlier, "no invalidation after INVALID");
        end
    end
    read_info(60, info, unused_refcnt, unused_gens);
    check(info == 32'h4, $sformatf("TBL_INFO 0x%08h", info));
    end_case();
endtask

task automatic case_define_random(input int count);
    tdesc_t d;
    logic [31:0] info;
    logic [31:0] unused_refcnt;
    logic [31:0] gens;
    int          valid_count = 0;
    logic [15:0] last_gen = 16'd0;
    bit          any_defined = 1'b0;
    begin_case($sformatf("DEFINE field checks (%0d random)", count));
    for (int k = 0; k < count; k++) begin
        d = good_desc(3'($urandom_range(7)), $urandom);
        case ($urandom_range(7))
            0: d.rows = 33'({$urandom_range(1), 32'($urandom_range(3))});
            1: d.dim = 11'($urandom);
            2: d.stride = 32'(row_size(d) - $urandom_range(3));
            3: d.base[1:0] = 2'($urandom);
            4: d.stride[1:0] = 2'($urandom);
            default: ;
        endcase
        define_table(61, d, desc_valid(d) ? `LG_TR_OK : `LG_TR_INVALID);
        if (desc_valid(d)) begin
            valid_count++;
            last_gen    = d.gen;
            any_defined = 1'b1;
        end
    end
    read_info(61, info, unused_refcnt, gens);
    check(info == (any_defined ? 32'h4 : 32'h0), "TBL_INFO after random defines");
    check(gens[31:16] == last_gen, "generation of the last valid define");
    check(valid_count > count / 4 && valid_count < count, "mix of valid and invalid cases");
    end_case();
endtask

task automatic case_define_activate();
    tdesc_t      d;
    tdesc_t      e;
    logic [31:0] info;
    logic [31:0] refcnt;
    logic [31:0] gens;
    logic [31:0] value;
    logic        slot;
    logic        defined;
    logic [`LG_TD_W-1:0] desc;
    begin_case("DEFINE then ACTIVATE of a new table");
    clear_irq();
    inv_log.delete();
    cinv_log.delete();
    d = good_desc(`LG_FMT_INT8, 2);
    define_table(5, d, `LG_TR_OK);
    rd(`LG_REG_IRQ_STATUS, value);
    check(value == 32'h2_0000, $sformatf("TBL_DONE alone after DEFINE: 0x%08h", value));
    check(inv_log.size() == 1, "one tracker invalidation");
    check(cinv_log.size() == 1, "one cache invalidation");
    if (inv_log.size() == 1) begin
        check(inv_log[0].table_id == 5 && inv_log[0].mask == 2'b10, "tracker invalidation of slot 1");
    end
    if (cinv_log.size() == 1) begin
        check(cinv_log[0].table_id == 5 && cinv_log[0].mask == 2'b10 && cinv_log[0].first == 0 &&
              cinv_log[0].count == 33'h1_0000_0000, "cache invalidation of every row of slot 1");
    end
    read_info(5, info, refcnt, gens);
    check(info == 32'h4, "slot 1 defined, slot 0 live");
    check(gens == 32'h0002_0000, "generation of slot 1");
    check(refcnt == 32'h0, "no references");
    // Jobs still see the undefined live slot
    admit(5, slot, defined, desc);
    check(slot == 1'b0 && defined == 1'b0, "admission before activation");
    read_info(5, info, refcnt, gens);
    check(refcnt == 32'h0, "no count for an undefined slot");
    // Activation needs the same generation
    activate_table(5, 3, `LG_TR_NOT_DEFINED);
    read_info(5, info, refcnt, gens);
    check(info == 32'h4, "nothing changed after NOT_DEFINED");
    activate_table(17, 0, `LG_TR_NOT_DEFINED);
    activate_table(5, 2, `LG_TR_OK);
    read_info(5, info, refcnt, gens);
    check(info == 32'h5, "slot 1 live");
    admit(5, slot, defined, desc);
    check(slot == 1'b1 && defined == 1'b1, "admission after activation");
    check(desc == pack_desc(d), "descriptor at admission");
    read_info(5, info, refcnt, gens);
    check(refcnt == 32'h0001_0000, "slot 1 referenced once");
    rd_expect(`LG_REG_RETIRED_LO, 32'h0);
    rd(`LG_REG_IRQ_STATUS, value);
    check(value == 32'h2_0000, "no retirement of an undefined slot");
    // A second define writes slot 0 and leaves slot 1 alone
    e = good_desc(`LG_FMT_BF16, 9);
    define_table(5, e, `LG_TR_OK);
    read_info(5, info, refcnt, gens);
    check(info == 32'h7, "both slots defined, slot 1 live");
    check(gens == 32'h0002_0009, "generations of both slots");
    check(inv_log.size() == 2 && inv_log[1].mask == 2'b01, "tracker invalidation of slot 0");
    admit(5, slot, defined, desc);
    check(slot == 1'b1 && desc == pack_desc(d), "live slot untouched by DEFINE");
    release_job(5, 1'b1);
    release_job(5, 1'b1);
    read_info(5, info, refcnt, gens);
    check(refcnt == 32'h0, "both references released");
    clear_irq();
    end_case();
endtask

task automatic case_busy_and_retire();
    tdesc_t      a;
    tdesc_t      b;
    tdesc_t      c;
    logic [31:0] info;
    logic [31:0] refcnt;
    logic [31:0] gens;
    logic [31:0] value;
    logic        slot;
    logic        defined;
    logic [`LG_TD_W-1:0] desc;
    int          earlier;
    begin_case("BUSY while referenced, retirement at count zero");
    clear_irq();
    a = good_desc(`LG_FMT_FP32, 100);
    b = good_desc(`LG_FMT_FP16, 101);
    c = good_desc(`LG_FMT_FP8, 102);
    define_table(33, a, `LG_TR_OK);
    activate_table(33, 100, `LG_TR_OK);
    admit(33, slot, defined, desc);
    admit(33, slot, defined, desc);
    check(slot == 1'b1 && defined && desc == pack_desc(a), "jobs on generation 100");
    define_table(33, b, `LG_TR_OK);
    activate_table(33, 101, `LG_TR_OK);
    read_info(33, info, refcnt, gens);
    check(info == 32'hE, $sformatf("slot 0 live, slot 1 retiring: 0x%08h", info));
    check(refcnt == 32'h0002_0000, "two jobs hold slot 1");
    rd_expect(`LG_REG_RETIRED_HI, 32'h0);
    admit(33, slot, defined, desc);
    check(slot == 1'b0 && desc == pack_desc(b), "new job on generation 101");
    // The referenced slot cannot be redefined
    earlier = inv_log.size();
    define_table(33, c, `LG_TR_BUSY);
    check(inv_log.size() == earlier && cinv_log.size() == earlier, "BUSY invalidates nothing");
    read_info(33, info, refcnt, gens);
    check(gens == {16'd100, 16'd101}, "BUSY changes no generation");
    check(info == 32'hE, "BUSY changes no slot state");
    // The first release leaves the slot retiring
    release_job(33, 1'b1);
    repeat (4) @(posedge clk);
    rd_expect(`LG_REG_RETIRED_HI, 32'h0);
    rd(`LG_REG_IRQ_STATUS, value);
    check(!value[`LG_IRQ_RETIRE], "no retirement while referenced");
    release_job(33, 1'b1);
    repeat (4) @(posedge clk);
    rd_expect(`LG_REG_RETIRED_HI, 32'h2);
    rd_expect(`LG_REG_RETIRED_LO, 32'h0);
    rd(`LG_REG_IRQ_STATUS, value);
    check(value[`LG_IRQ_RETIRE], "RETIRE interrupt");
    read_info(33, info, refcnt, gens);
    check(info == 32'h6, "retiring cleared");
    // RETIRED is write-one-to-clear
    wr(`LG_REG_RETIRED_HI, 32'h0);
    rd_expect(`LG_REG_RETIRED_HI, 32'h2);
    wr(`LG_REG_RETIRED_HI, 32'h2);
    rd_expect(`LG_REG_RETIRED_HI, 32'h0);
    // Now the old slot takes the next generation
    define_table(33, c, `LG_TR_OK);
    read_info(33, info, refcnt, gens);
    check(gens == {16'd102, 16'd101}, "slot 1 holds generation 102");
    // An old slot with no references retires as the activation finishes
    clear_irq();
    activate_table(33, 102, `LG_TR_OK);
    rd_expect(`LG_REG_RETIRED_HI, 32'h0);
    rd(`LG_REG_IRQ_STATUS, value);
    check(!value[`LG_IRQ_RETIRE], "old slot still referenced by one job");
    release_job(33, 1'b0);
    repeat (4) @(posedge clk);
    rd_expect(`LG_REG_RETIRED_HI, 32'h2);
    clear_irq();
    define_table(33, b, `LG_TR_OK);
    activate_table(33, 101, `LG_TR_OK);
    rd_expect(`LG_REG_RETIRED_HI, 32'h2);
    rd(`LG_REG_IRQ_STATUS, value);
    check(value[`LG_IRQ_RETIRE] && value[`LG_IRQ_TBL_DONE], "immediate retirement");
    read_info(33, info, refcnt, gens);
    check(info == 32'h6, "slot 0 live, nothing retiring");
    // Low half of RETIRED
    clear_irq();
    define_table(7, a, `LG_TR_OK);
    activate_table(7, 100, `LG_TR_OK);
    define_table(7, b, `LG_TR_OK);
    activate_table(7, 101, `LG_TR_OK);
    rd_expect(`LG_REG_RETIRED_LO, 32'h80);
    clear_irq();
    end_case();
endtask

task automatic case_rollback();
    tdesc_t      a;
    tdesc_t      b;
    logic [31:0] info;
    logic [31:0] unused_refcnt;
    logic [31:0] unused_gens;
    logic        slot;
    logic        unused_defined;
    logic [`LG_TD_W-1:0] desc;
    begin_case("ACTIVATE back to a retiring generation");
    clear_irq();
    a = good_desc(`LG_FMT_INT4, 40);
    b = good_desc(`LG_FMT_FP32, 41);
    define_table(20, a, `LG_TR_OK);
    activate_table(20, 40, `LG_TR_OK);
    admit(20, slot, unused_defined, desc);
    define_table(20, b, `LG_TR_OK);
    activate_table(20, 41, `LG_TR_OK);
    read_info(20, info, unused_refcnt, unused_gens);
    check(info == 32'hE, "generation 40 retiring");
    // Generation 41 was never used, so it retires at once, and generation
    // 40 is live again without being reported
    activate_table(20, 40, `LG_TR_OK);
    read_info(20, info, unused_refcnt, unused_gens);
    check(info == 32'h7, "generation 40 live again, 41 not retiring");
    rd_expect(`LG_REG_RETIRED_LO, 32'h0010_0000);
    wr(`LG_REG_RETIRED_LO, 32'h0010_0000);
    admit(20, slot, unused_defined, desc);
    check(slot == 1'b1 && desc == pack_desc(a), "jobs on generation 40");
    release_job(20, 1'b1);
    release_job(20, 1'b1);
    repeat (4) @(posedge clk);
    rd_expect(`LG_REG_RETIRED_LO, 32'h0);
    clear_irq();
    end_case();
endtask

// Admissions in every cycle while an activation runs
task automatic case_adjacent_admissions();
    tdesc_t      a;
    tdesc_t      b;
    logic [31:0] refcnt;
    logic [31:0] info;
    logic [31:0] unused_gens;
    logic        slots[$];
    logic [`LG_TD_W-1:0] descs[$];
    int          switches;
    int          on_new;
    int          on_old;
    begin_case("activation between two admissions in adjacent cycles");
    a = good_desc(`LG_FMT_BF16, 500);
    b = good_desc(`LG_FMT_INT8, 501);
    define_table(12, a, `LG_TR_OK);
    activate_table(12, 500, `LG_TR_OK);
    define_table(12, b, `LG_TR_OK);
    clear_irq();
    // Admissions start with the command and run for 16 cycles, which
    // covers the flip and keeps the count within the 32 job slots
    wr(`LG_REG_TBL_GEN, 32'd501);
    fork
        table_cmd_expect(`LG_TC_ACTIVATE, 12, `LG_TR_OK);
        begin
            while (!tbl_cmd_valid) @(posedge clk);
            adm_valid <= 1'b1;
            adm_table <= 6'd12;
            @(posedge clk);
            for (int k = 0; k < 15; k++) begin
                slots.push_back(adm_slot);
                check(adm_defined, "defined at every admission");
                @(posedge clk);
                descs.push_back(adm_desc);
            end
            adm_valid <= 1'b0;
            slots.push_back(adm_slot);
            @(posedge clk);
            descs.push_back(adm_desc);
        end
    join
    switches = 0;
    on_new   = 0;
    on_old   = 0;
    foreach (slots[i]) begin
        if (i > 0 && slots[i] != slots[i-1]) switches++;
        if (slots[i] == 1'b0) on_new++;
        else on_old++;
        check(descs[i] == pack_desc(slots[i] ? a : b), $sformatf("descriptor of admission %0d", i));
    end
    check(slots[0] == 1'b1 && slots[slots.size()-1] == 1'b0, "old slot first, new slot last");
    check(switches == 1, $sformatf("%0d switches between slots", switches));
    read_info(12, info, refcnt, unused_gens);
    check(refcnt[21:16] == 6'(on_old) && refcnt[5:0] == 6'(on_new),
          $sformatf("counts %0d/%0d, expected %0d/%0d", refcnt[21:16], refcnt[5:0], on_old, on_new));
    check(info == 32'hE, "old slot retiring");
    for (int i = 0; i < on_old; i++) release_job(12, 1'b1);
    for (int i = 0; i < on_new; i++) release_job(12, 1'b0);
    repeat (4) @(posedge clk);
    rd_expect(`LG_REG_RETIRED_LO, 32'h1000);
    read_info(12, info, refcnt, unused_gens);
    check(refcnt == 32'h0, "every reference released");
    clear_irq();
    end_case();
endtask

// Releases and admissions of one slot in the same cycle
task automatic case_count_same_cycle();
    tdesc_t      a;
    logic [31:0] unused_info;
    logic [31:0] refcnt;
    logic [31:0] unused_gens;
    begin_case("admission and release of one slot in the same cycle");
    a = good_desc(`LG_FMT_FP32, 7);
    define_table(2, a, `LG_TR_OK);
    activate_table(2, 7, `LG_TR_OK);
    for (int i = 0; i < 3; i++) begin
        adm_valid <= 1'b1;
        adm_table <= 6'd2;
        @(posedge clk);
    end
    adm_valid <= 1'b0;
    @(posedge clk);
    // The release driver takes one entry per cycle, so twenty releases line
    // up with twenty admissions once the first one is on rel_valid
    for (int i = 0; i < 20; i++) rel_queue.push_back('{2, 1'b1});
    @(posedge clk);
    for (int i = 0; i < 20; i++) begin
        adm_valid <= 1'b1;
        adm_table <= 6'd2;
        @(posedge clk);
    end
    adm_valid <= 1'b0;
    @(posedge clk);
    read_info(2, unused_info, refcnt, unused_gens);
    check(refcnt == 32'h0003_0000, $sformatf("count 3 kept, read 0x%08h", refcnt));
    for (int i = 0; i < 3; i++) release_job(2, 1'b1);
    // Thirty-two jobs, one per job slot, fit the counter
    for (int i = 0; i < `LG_NUM_JOBS; i++) begin
        adm_valid <= 1'b1;
        adm_table <= 6'd2;
        @(posedge clk);
    end
    adm_valid <= 1'b0;
    @(posedge clk);
    read_info(2, unused_info, refcnt, unused_gens);
    check(refcnt == 32'h0020_0000, $sformatf("32 references, read 0x%08h", refcnt));
    for (int i = 0; i < `LG_NUM_JOBS; i++) release_job(2, 1'b1);
    read_info(2, unused_info, refcnt, unused_gens);
    check(refcnt == 32'h0, "all released");
    end_case();
endtask

task automatic case_invalidate();
    logic [31:0] value;
`ifndef TB_NO_CACHE
    logic [31:0] stat;
    int          earlier;
`endif
    begin_case("INVALIDATE ranges and the pending rule");
    clear_irq();
    inv_log.delete();
    cinv_log.delete();
    // Count zero finishes at once and touches nothing
    wr(`LG_REG_INV_FIRST, 32'd1234);
    wr(`LG_REG_INV_COUNT_LO, 32'd0);
    wr(`LG_REG_INV_COUNT_HI, 32'd0);
    table_cmd_expect(`LG_TC_INVALIDATE, 44, `LG_TR_OK);
    check(inv_log.size() == 0 && cinv_log.size() == 0, "count zero sends nothing");
    rd(`LG_REG_IRQ_STATUS, value);
    check(value == 32'h2_0000, "TBL_DONE for count zero");
    clear_irq();
    // A range of both slots
    wr(`LG_REG_INV_FIRST, 32'd77);
    wr(`LG_REG_INV_COUNT_LO, 32'd1000);
    table_cmd_expect(`LG_TC_INVALIDATE, 44, `LG_TR_OK);
    check(inv_log.size() == 1 && inv_log[0].table_id == 44 && inv_log[0].mask == 2'b11,
          "tracker invalidation of both slots");
    check(cinv_log.size() == 1 && cinv_log[0].table_id == 44 && cinv_log[0].mask == 2'b11 &&
          cinv_log[0].first == 77 && cinv_log[0].count == 1000, "cache range");
    // The full count 2^32
    wr(`LG_REG_INV_FIRST, 32'd0);
    wr(`LG_REG_INV_COUNT_LO, 32'd0);
    wr(`LG_REG_INV_COUNT_HI, 32'd1);
    table_cmd_expect(`LG_TC_INVALIDATE, 63, `LG_TR_OK);
    check(cinv_log.size() == 2 && cinv_log[1].count == 33'h1_0000_0000 &&
          cinv_log[1].table_id == 63, "cache range of 2^32 rows");
`ifndef TB_NO_CACHE
    // A slow cache keeps the command pending, and a second command is refused
    cache_delay_max = 80;
    cache_ready_pct = 30;
    wr(`LG_REG_INV_COUNT_HI, 32'd0);
    wr(`LG_REG_INV_COUNT_LO, 32'd5);
    earlier = inv_log.size();
    wr(`LG_REG_TBL_CMD, 32'h0000_0301);
    rd(`LG_REG_TBL_CMD_STAT, stat);
    if (stat[0]) begin
        wr(`LG_REG_TBL_CMD, 32'h0000_0302, SLVERR);
        wr(`LG_REG_TBL_CMD, 32'h0000_0103, SLVERR);
    end
    do rd(`LG_REG_TBL_CMD_STAT, stat); while (stat[0]);
    check(stat[13:8] == 6'd1 && stat[7:4] == `LG_TR_OK, "result of the first command");
    repeat (10) @(posedge clk);
    check(inv_log.size() == earlier + 1, "refused commands never ran");
    cache_delay_max = 8;
    cache_ready_pct = 60;
`endif
    clear_irq();
    end_case();
endtask

task automatic case_command_zero();
    logic [31:0] stat_before;
    logic [31:0] value;
    begin_case("TBL_CMD with command field zero starts nothing");
    rd(`LG_REG_TBL_CMD_STAT, stat_before);
    clear_irq();
    wr(`LG_REG_TBL_CMD, 32'h0000_0009);
    repeat (10) @(posedge clk);
    rd_expect(`LG_REG_TBL_CMD_STAT, stat_before);
    rd(`LG_REG_IRQ_STATUS, value);
    check(value == 32'h0, "no TBL_DONE");
    end_case();
endtask

// ----------------------------------------------------------------------
// Abort and hazards

task automatic case_abort();
    logic [31:0] value;
    longint      start;
    begin_case("abort broadcast, aborts together, each done on its own");
    clear_irq();
    abort_bcast_log.delete();
    abort_done_log.delete();
    abort_done_time.delete();
    // A queue with nothing in flight finishes in a few cycles
    abort_req_valid <= 1'b1;
    abort_req_queue <= 4'd3;
    @(posedge clk);
    abort_req_valid <= 1'b0;
    repeat (8) @(posedge clk);
    check(abort_bcast_log.size() == 1 && abort_bcast_log[0] == 3, "one broadcast for queue 3");
    check(abort_done_log.size() == 1 && abort_done_log[0] == 3, "done for queue 3");
    rd(`LG_REG_IRQ_STATUS, value);
    check(value == 32'h8_0000, "ABORT_DONE interrupt");
    clear_irq();
    // Three aborts written back to back are all broadcast at once, and
    // each finishes as soon as its own queue is free
    abort_bcast_log.delete();
    abort_done_log.delete();
    abort_done_time.delete();
    busy[0] <= 16'h0040;
    busy[5] <= 16'h0040;
    busy[1] <= 16'hFF00;
    abort_req_valid <= 1'b1;
    abort_req_queue <= 4'd6;
    @(posedge clk);
    abort_req_valid <= 1'b1;
    abort_req_queue <= 4'd12;
    @(posedge clk);
    abort_req_valid <= 1'b1;
    abort_req_queue <= 4'd1;
    @(posedge clk);
    abort_req_valid <= 1'b0;
    repeat (30) @(posedge clk);
    check(abort_bcast_log.size() == 3 && abort_bcast_log[0] == 6 && abort_bcast_log[1] == 12 &&
          abort_bcast_log[2] == 1, $sformatf("every abort broadcast in request order: %p", abort_bcast_log));
    check(abort_done_log.size() == 1 && abort_done_log[0] == 1, "queue 1 done while 6 and 12 are busy");
    busy[0] <= 16'h0000;
    repeat (10) @(posedge clk);
    check(abort_done_log.size() == 1, "queue 6 still busy in output");
    start = cycle;
    busy[5] <= 16'h0000;
    repeat (20) @(posedge clk);
    check(abort_done_log.size() == 2 && abort_done_log[1] == 6, "queue 6 done, 12 waits for fetch");
    if (abort_done_time.size() == 2) begin
        check(abort_done_time[1] - start <= 3, "done soon after busy clears");
    end
    busy[1] <= 16'h0000;
    repeat (10) @(posedge clk);
    check(abort_bcast_log.size() == 3, "no queue broadcast twice");
    check(abort_done_log.size() == 3 && abort_done_log[2] == 12, "queue 12 done");
    // Sixteen aborts on consecutive cycles, all released in one cycle, are
    // reported one per cycle with no queue lost
    abort_bcast_log.delete();
    abort_done_log.delete();
    abort_done_time.delete();
    busy[2] <= 16'hFFFF;
    for (int q = 0; q < `LG_NUM_QUEUES; q++) begin
        abort_req_valid <= 1'b1;
        abort_req_queue <= 4'(15 - q);
        @(posedge clk);
    end
    abort_req_valid <= 1'b0;
    repeat (10) @(posedge clk);
    check(abort_bcast_log.size() == `LG_NUM_QUEUES && abort_done_log.size() == 0,
          "sixteen broadcasts and no done while busy");
    busy[2] <= 16'h0000;
    repeat (30) @(posedge clk);
    check(abort_done_log.size() == `LG_NUM_QUEUES, "sixteen aborts done");
    for (int q = 0; q < `LG_NUM_QUEUES && q < abort_done_log.size(); q++) begin
        check(abort_done_log[q] == q, $sformatf("done order lowest first: %p", abort_done_log));
    end
    clear_irq();
    // Every busy source holds the abort
    for (int k = 0; k < 8; k++) begin
        abort_done_log.delete();
        busy[k] <= 16'h0001;
        abort_req_valid <= 1'b1;
        abort_req_queue <= 4'd0;
        @(posedge clk);
        abort_req_valid <= 1'b0;
        repeat (12) @(posedge clk);
        check(abort_done_log.size() == 0, $sformatf("busy source %0d holds the abort", k));
        busy[k] <= 16'h0000;
        repeat (6) @(posedge clk);
        check(abort_done_log.size() == 1, $sformatf("done after busy source %0d clears", k));
    end
    clear_irq();
    end_case();
endtask

task automatic case_hazards();
    logic [`LG_KEY_W-1:0] keys[`LG_NUM_USLOTS];
    logic [`LG_NUM_USLOTS-1:0] expect_valid;
    int slot;
    begin_case("write-hazard table take and release");
    check(haz_valid == '0, "no hazard after reset");
    expect_valid = '0;
    for (int k = 0; k < 200; k++) begin
        int take_slot;
        int release_slot;
        take_slot    = -1;
        release_slot = -1;
        if ($urandom_range(1) != 0) begin
            slot = $urandom_range(`LG_NUM_USLOTS - 1);
            if (!expect_valid[slot]) take_slot = slot;
        end
        if ($urandom_range(1) != 0) begin
            slot = $urandom_range(`LG_NUM_USLOTS - 1);
            if (expect_valid[slot]) release_slot = slot;
        end
        if (take_slot >= 0) begin
            keys[take_slot] = `LG_KEY_W'({$urandom, $urandom});
            haz_take_valid <= 1'b1;
            haz_take_slot  <= 3'(take_slot);
            haz_take_key   <= keys[take_slot];
            expect_valid[take_slot] = 1'b1;
        end
        if (release_slot >= 0) begin
            haz_release_valid <= 1'b1;
            haz_release_slot  <= 3'(release_slot);
            expect_valid[release_slot] = 1'b0;
        end
        @(posedge clk);
        haz_take_valid    <= 1'b0;
        haz_release_valid <= 1'b0;
        @(posedge clk);
        check(haz_valid == expect_valid, $sformatf("haz_valid %b expected %b", haz_valid, expect_valid));
        for (int s = 0; s < `LG_NUM_USLOTS; s++) begin
            if (expect_valid[s]) begin
                check(haz_key[s*`LG_KEY_W+:`LG_KEY_W] == keys[s], $sformatf("key of slot %0d", s));
            end
        end
    end
    // Release and take of different slots in one cycle
    if (expect_valid[0] == 1'b0) begin
        haz_take_valid <= 1'b1;
        haz_take_slot  <= 3'd0;
        haz_take_key   <= '1;
        @(posedge clk);
        haz_take_valid <= 1'b0;
        expect_valid[0] = 1'b1;
        keys[0] = '1;
        @(posedge clk);
    end
    haz_release_valid <= 1'b1;
    haz_release_slot  <= 3'd0;
    haz_take_valid    <= !expect_valid[7];
    haz_take_slot     <= 3'd7;
    haz_take_key      <= '0;
    @(posedge clk);
    haz_release_valid <= 1'b0;
    haz_take_valid    <= 1'b0;
    @(posedge clk);
    check(!haz_valid[0] && haz_valid[7], "release and take in one cycle");
    for (int s = 0; s < `LG_NUM_USLOTS; s++) begin
        if (haz_valid[s]) begin
            haz_release_valid <= 1'b1;
            haz_release_slot  <= 3'(s);
            @(posedge clk);
        end
    end
    haz_release_valid <= 1'b0;
    @(posedge clk);
    check(haz_valid == '0, "all released");
    end_case();
endtask

// ----------------------------------------------------------------------
// AXI traffic

task automatic case_axi_random(input int ops);
    logic [31:0] shadow[logic [15:0]];
    logic [31:0] masks[logic [15:0]];
    logic [15:0] addrs[$];
    logic [15:0] addr;
    logic [31:0] value;
    logic [1:0]  resp;
    begin_case($sformatf("random AXI4-Lite traffic with back-pressure (%0d accesses)", ops));
    foreach (global_rw[i]) begin
        if (global_rw[i].addr != `LG_REG_IRQ_ENABLE) begin
            addrs.push_back(global_rw[i].addr);
            masks[global_rw[i].addr] = global_rw[i].mask;
        end
    end
    for (int q = 0; q < NQ; q++) begin
        foreach (queue_rw[i]) begin
            if (queue_rw[i].addr != Q_SQ_SIZE && queue_rw[i].addr != Q_CQ_SIZE) begin
                addrs.push_back(qreg(q, queue_rw[i].addr));
                masks[qreg(q, queue_rw[i].addr)] = queue_rw[i].mask;
            end
        end
    end
    foreach (addrs[i]) begin
        rd(addrs[i], value);
        shadow[addrs[i]] = value;
    end
    for (int k = 0; k < ops; k++) begin
        addr = addrs[$urandom_range(addrs.size() - 1)];
        value = $urandom;
        if ((addr & 16'h3F) == Q_WEIGHT && addr >= 16'h1000 && (value & 32'hF) == 0) value |= 32'h1;
        case ($urandom_range(3))
            0: begin
                wr(addr, value);
                shadow[addr] = value & masks[addr];
            end
            1: rd_expect(addr, shadow[addr]);
            default: begin
                // A write and a read of another register at the same time
                logic [15:0] other;
                logic [31:0] data;
                do other = addrs[$urandom_range(addrs.size() - 1)]; while (other == addr);
                fork
                    begin
                        axil_write(addr, value, 4'hF, resp);
                        check(resp == OKAY, "concurrent write response");
                    end
                    begin
                        axil_read(other, data, resp);
                        check(resp == OKAY && data == shadow[other],
                              $sformatf("concurrent read 0x%04h = 0x%08h, expected 0x%08h", other,
                                        data, shadow[other]));
                    end
                join
                shadow[addr] = value & masks[addr];
            end
        endcase
    end
    foreach (addrs[i]) rd_expect(addrs[i], shadow[addrs[i]]);
    end_case();
endtask

// AW and W offered in both orders and far apart
task automatic case_aw_w_order();
    int saved;
    begin_case("AW before W, W before AW, and both together");
    saved = delay_max;
    delay_max = 0;
    for (int k = 0; k < 30; k++) begin
        logic [31:0] value;
        int aw_wait;
        int w_wait;
        value   = $urandom;
        aw_wait = (k % 3 == 0) ? 0 : $urandom_range(12);
        w_wait  = (k % 3 == 1) ? 0 : $urandom_range(12);
        fork
            begin
                repeat (aw_wait) @(posedge clk);
                awvalid <= 1'b1;
                awaddr  <= `LG_REG_TBL_STRIDE;
                do @(posedge clk); while (!awready);
                awvalid <= 1'b0;
            end
            begin
                repeat (w_wait) @(posedge clk);
                wvalid <= 1'b1;
                wdata  <= value;
                wstrb  <= 4'hF;
                do @(posedge clk); while (!wready);
                wvalid <= 1'b0;
            end
        join
        while (!(bvalid && bready)) @(posedge clk);
        check(bresp == OKAY, "response");
        @(posedge clk);
        rd_expect(`LG_REG_TBL_STRIDE, value);
    end
    // A second write is held while the first response waits
    bready_hold = 1'b1;
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= `LG_REG_TBL_GEN;
    wvalid  <= 1'b1;
    wdata   <= 32'h1111;
    wstrb   <= 4'hF;
    @(posedge clk);
    while (!awready) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    while (!bvalid) @(posedge clk);
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    wdata   <= 32'h2222;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    repeat (10) @(posedge clk);
    check(bvalid && bresp == OKAY, "first response still offered");
    check(u_regs.stage_gen_reg == 16'h1111, "second write waits for the first response");
    bready_hold = 1'b0;
    for (int n = 0; n < 2; n++) begin
        @(posedge clk);
        while (!(bvalid && bready)) @(posedge clk);
        check(bresp == OKAY, "held write response");
    end
    @(posedge clk);
    rd_expect(`LG_REG_TBL_GEN, 32'h2222);
    delay_max = saved;
    end_case();
endtask

task automatic case_reset_in_traffic();
    begin_case("reset in the middle of traffic");
    wr(`LG_REG_TBL_DIM, 32'h44);
    wr(qreg(8, Q_WEIGHT), 32'h5);
    fork
        forever begin
            logic [1:0] unused_resp;
            axil_write(`LG_REG_TBL_STRIDE, $urandom, 4'hF, unused_resp);
        end
        forever begin
            logic [1:0] unused_resp;
            logic [31:0] unused_data;
            axil_read(`LG_REG_ID, unused_data, unused_resp);
        end
    join_none
    repeat ($urandom_range(20, 60)) @(posedge clk);
    disable fork;
    rst_n <= 1'b0;
    drive_idle();
    repeat (2) @(posedge clk);
    // Nothing is offered while in reset, and everything is back at reset
    check(!bvalid && !rvalid, "no response in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    rd_expect(`LG_REG_TBL_DIM, 32'h0);
    rd_expect(`LG_REG_TBL_STRIDE, 32'h0);
    rd_expect(qreg(8, Q_WEIGHT), 32'h1);
    rd_expect(`LG_REG_ID, 32'h4C47_5231);
    end_case();
endtask

// ----------------------------------------------------------------------

task automatic run_all();
    apply_reset(5);
    case_reset_values();
    case_first_cycle(1);
    case_first_cycle(7);
    case_rw_registers();
    case_read_only();
    case_write_only();
    case_unmapped();
    case_strobes();
    case_interrupts();
    case_status_inputs();
    // Everything below runs with back-pressure and random channel delays
    ready_pct       = 60;
    delay_max       = 4;
`ifndef TB_NO_CACHE
    cache_ready_pct = 60;
    cache_delay_max = 8;
`endif
    case_queue_cfg_port();
    case_queue_commands();
    case_ring_by_state();
    case_size_resets();
    case_weight();
    case_define_fields();
    case_define_random(300);
    case_define_activate();
    case_busy_and_retire();
    case_rollback();
    case_adjacent_admissions();
    case_count_same_cycle();
    case_invalidate();
    case_command_zero();
    case_abort();
    case_hazards();
    case_aw_w_order();
    case_axi_random(1500);
    case_reset_in_traffic();
    apply_reset(3);
    case_reset_values();
endtask
