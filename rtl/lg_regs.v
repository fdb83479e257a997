`include "lg_defines.vh"

// AXI4-Lite register slave with the queue registers, table staging and
// command registers, interrupt status and the table descriptor store. Each
// AXI channel has a one-entry holding register, so every ready is a flop and
// no input reaches an output in the same cycle. A write runs once both its
// address and data are held and the previous response has been taken.
module lg_regs (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_axil_awvalid,
    output wire                                     s_axil_awready,
    input  wire [              `LG_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                              2:0] s_axil_awprot,
    input  wire                                     s_axil_wvalid,
    output wire                                     s_axil_wready,
    input  wire [              `LG_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [            `LG_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output wire                                     s_axil_bvalid,
    input  wire                                     s_axil_bready,
    output wire [                              1:0] s_axil_bresp,
    input  wire                                     s_axil_arvalid,
    output wire                                     s_axil_arready,
    input  wire [              `LG_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                              2:0] s_axil_arprot,
    output wire                                     s_axil_rvalid,
    input  wire                                     s_axil_rready,
    output wire [              `LG_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                              1:0] s_axil_rresp,
    output wire                                     irq,
    output wire [    `LG_NUM_QUEUES*`LG_QCFG_W-1:0] q_cfg,
    output wire [               `LG_NUM_QUEUES-1:0] q_sq_reset,
    output wire [               `LG_NUM_QUEUES-1:0] q_cq_reset,
    output wire                                     q_cmd_valid,
    output wire [                  `LG_QUEUE_W-1:0] q_cmd_queue,
    output wire [                     `LG_QC_W-1:0] q_cmd_op,
    input  wire [      `LG_NUM_QUEUES*`LG_QS_W-1:0] q_state,
    input  wire [            `LG_NUM_QUEUES*16-1:0] q_sq_head,
    input  wire [            `LG_NUM_QUEUES*16-1:0] q_cq_tail,
    input  wire [             `LG_NUM_QUEUES*8-1:0] q_err_cause,
    input  wire [               `LG_NUM_QUEUES-1:0] q_quiet,
    input  wire [                 `LG_NUM_JOBS-1:0] q_job_busy,
    input  wire [               `LG_NUM_QUEUES-1:0] q_comp_pulse,
    input  wire                                     q_err_pulse,
    input  wire                                     adm_valid,
    input  wire [                  `LG_TABLE_W-1:0] adm_table,
    output wire                                     adm_slot,
    output wire                                     adm_defined,
    output wire [                     `LG_TD_W-1:0] adm_desc,
    input  wire                                     rel_valid,
    input  wire [                  `LG_TABLE_W-1:0] rel_table,
    input  wire                                     rel_slot,
    output wire                                     tbl_cmd_valid,
    output wire [                     `LG_TC_W-1:0] tbl_cmd_op,
    output wire [                  `LG_TABLE_W-1:0] tbl_cmd_table,
    output wire [                     `LG_TD_W-1:0] tbl_cmd_desc,
    output wire [                    `LG_ROW_W-1:0] tbl_cmd_first,
    output wire [                   `LG_ROWS_W-1:0] tbl_cmd_count,
    input  wire                                     tbl_cmd_done,
    input  wire [                     `LG_TR_W-1:0] tbl_cmd_result,
    output wire [               `LG_NUM_TABLES-1:0] tbl_live,
    output wire [             2*`LG_NUM_TABLES-1:0] tbl_defined,
    output wire [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    output wire [   2*`LG_NUM_TABLES*`LG_GEN_W-1:0] tbl_gens,
    input  wire [               `LG_NUM_TABLES-1:0] tbl_retiring,
    input  wire                                     tbl_wr_valid,
    input  wire [                  `LG_TABLE_W-1:0] tbl_wr_table,
    input  wire                                     tbl_wr_slot,
    input  wire [                     `LG_TD_W-1:0] tbl_wr_desc,
    input  wire                                     tbl_flip_valid,
    input  wire [                  `LG_TABLE_W-1:0] tbl_flip_table,
    input  wire                                     retire_valid,
    input  wire [                  `LG_TABLE_W-1:0] retire_table,
    input  wire                                     abort_done_valid,
    input  wire                                     upd_present,
    input  wire                                     trk_init_done,
    input  wire                                     fetch_init_done
);

    localparam NQ = `LG_NUM_QUEUES;
    localparam AW = `LG_AXIL_ADDR_W;
    localparam DW = `LG_AXIL_DATA_W;
    localparam QUEUE_END = `LG_REG_QUEUE_BASE + NQ * `LG_REG_QUEUE_STRIDE;
    localparam [DW-1:0] CAPS_VALUE = (`LG_NUM_LANES << 24) | (`LG_NUM_TABLES << 16) |
        (`LG_NUM_QUEUES << 8);

    // Register map lookups shared by the read and the write side
    function automatic global_mapped;
        input [AW-1:0] addr;
        begin
            case (addr)
                `LG_REG_ID, `LG_REG_CAPS, `LG_REG_STATUS, `LG_REG_IRQ_STATUS,
                `LG_REG_IRQ_ENABLE, `LG_REG_RETIRED_LO, `LG_REG_RETIRED_HI,
                `LG_REG_TBL_BASE_LO, `LG_REG_TBL_BASE_HI, `LG_REG_TBL_ROWS_LO,
                `LG_REG_TBL_ROWS_HI, `LG_REG_TBL_DIM, `LG_REG_TBL_FMT,
                `LG_REG_TBL_STRIDE, `LG_REG_TBL_GEN, `LG_REG_INV_FIRST,
                `LG_REG_INV_COUNT_LO, `LG_REG_INV_COUNT_HI, `LG_REG_TBL_CMD,
                `LG_REG_TBL_CMD_STAT, `LG_REG_TBL_SEL, `LG_REG_TBL_INFO,
                `LG_REG_TBL_REFCNT, `LG_REG_TBL_GENS:
                global_mapped = 1'b1;
                default: global_mapped = 1'b0;
            endcase
        end
    endfunction

    function automatic global_read_only;
        input [AW-1:0] addr;
        begin
            case (addr)
                `LG_REG_ID, `LG_REG_CAPS, `LG_REG_STATUS, `LG_REG_TBL_CMD_STAT,
                `LG_REG_TBL_INFO, `LG_REG_TBL_REFCNT, `LG_REG_TBL_GENS:
                global_read_only = 1'b1;
                default: global_read_only = 1'b0;
            endcase
        end
    endfunction

    function automatic queue_mapped;
        input [5:0] offset;
        begin
            case (offset)
                `LG_REG_Q_SQ_BASE_LO, `LG_REG_Q_SQ_BASE_HI, `LG_REG_Q_SQ_SIZE,
                `LG_REG_Q_SQ_TAIL, `LG_REG_Q_SQ_HEAD, `LG_REG_Q_CQ_BASE_LO,
                `LG_REG_Q_CQ_BASE_HI, `LG_REG_Q_CQ_SIZE, `LG_REG_Q_CQ_TAIL,
                `LG_REG_Q_CQ_HEAD, `LG_REG_Q_CMD, `LG_REG_Q_STATUS, `LG_REG_Q_WEIGHT:
                queue_mapped = 1'b1;
                default: queue_mapped = 1'b0;
            endcase
        end
    endfunction

    function automatic queue_read_only;
        input [5:0] offset;
        begin
            queue_read_only = (offset == `LG_REG_Q_SQ_HEAD) || (offset == `LG_REG_Q_CQ_TAIL) ||
                (offset == `LG_REG_Q_STATUS);
        end
    endfunction

    function automatic queue_ring_reg;
        input [5:0] offset;
        begin
            queue_ring_reg = (offset == `LG_REG_Q_SQ_BASE_LO) ||
                (offset == `LG_REG_Q_SQ_BASE_HI) || (offset == `LG_REG_Q_SQ_SIZE) ||
                (offset == `LG_REG_Q_CQ_BASE_LO) || (offset == `LG_REG_Q_CQ_BASE_HI) ||
                (offset == `LG_REG_Q_CQ_SIZE);
        end
    endfunction

    function automatic queue_cmd_legal;
        input [`LG_QS_W-1:0] state;
        input [`LG_QC_W-1:0] op;
        begin
            case (op)
                `LG_QC_RESUME:
                queue_cmd_legal = (state == `LG_QS_IDLE) || (state == `LG_QS_PAUSED) ||
                    (state == `LG_QS_DRAINING) || (state == `LG_QS_ERROR) ||
                    (state == `LG_QS_ABORTED);
                `LG_QC_PAUSE: queue_cmd_legal = (state == `LG_QS_RUNNING);
                `LG_QC_DRAIN:
                queue_cmd_legal = (state == `LG_QS_RUNNING) || (state == `LG_QS_PAUSED);
                `LG_QC_ABORT:
                queue_cmd_legal = (state == `LG_QS_RUNNING) || (state == `LG_QS_PAUSED) ||
                    (state == `LG_QS_DRAINING) || (state == `LG_QS_ERROR);
                default: queue_cmd_legal = 1'b0;
            endcase
        end
    endfunction

    // AXI channel holding registers
    reg aw_full_reg;
    reg [AW-1:0] aw_addr_reg;
    reg w_full_reg;
    reg [DW-1:0] w_data_reg;
    reg [DW/8-1:0] w_strb_reg;
    reg b_valid_reg;
    reg [1:0] b_resp_reg;
    reg ar_full_reg;
    reg [AW-1:0] ar_addr_reg;
    reg r_valid_reg;
    reg [DW-1:0] r_data_reg;
    reg [1:0] r_resp_reg;

    // Global registers
    reg [`LG_IRQ_W-1:0] irq_status_reg;
    reg [`LG_IRQ_W-1:0] irq_enable_reg;
    reg irq_reg;
    reg [`LG_NUM_TABLES-1:0] retired_reg;
    reg [`LG_ADDR_W-1:0] stage_base_reg;
    reg [`LG_ROWS_W-1:0] stage_rows_reg;
    reg [`LG_DIM_W-1:0] stage_dim_reg;
    reg [`LG_FMT_W-1:0] stage_fmt_reg;
    reg stage_cache_reg;
    reg [`LG_ROW_W-1:0] stage_stride_reg;
    reg [`LG_GEN_W-1:0] stage_gen_reg;
    reg [`LG_ROW_W-1:0] inv_first_reg;
    reg [`LG_ROWS_W-1:0] inv_count_reg;
    reg [`LG_TABLE_W-1:0] tbl_sel_reg;

    // Table command
    reg cmd_pending_reg;
    reg cmd_valid_reg;
    reg [`LG_TC_W-1:0] cmd_op_reg;
    reg [`LG_TABLE_W-1:0] cmd_table_reg;
    reg [`LG_TR_W-1:0] stat_result_reg;
    reg [`LG_TABLE_W-1:0] stat_table_reg;

    // Queue registers
    reg [31:7] sq_base_lo_reg[0:NQ-1];
    reg [31:0] sq_base_hi_reg[0:NQ-1];
    reg [3:0] sq_size_reg[0:NQ-1];
    reg [15:0] sq_tail_reg[0:NQ-1];
    reg [31:5] cq_base_lo_reg[0:NQ-1];
    reg [31:0] cq_base_hi_reg[0:NQ-1];
    reg [3:0] cq_size_reg[0:NQ-1];
    reg [15:0] cq_head_reg[0:NQ-1];
    reg [3:0] weight_reg[0:NQ-1];
    reg [NQ-1:0] sq_reset_reg;
    reg [NQ-1:0] cq_reset_reg;
    reg q_cmd_valid_reg;
    reg [`LG_QUEUE_W-1:0] q_cmd_queue_reg;
    reg [`LG_QC_W-1:0] q_cmd_op_reg;

    integer q;

    // Write decode
    // The queue blocks start on a 1 KB boundary, so the queue number and the
    // offset are plain address bits.
    wire write_in_queue = (aw_addr_reg >= `LG_REG_QUEUE_BASE) && (aw_addr_reg < QUEUE_END);
    wire [`LG_QUEUE_W-1:0] write_queue = aw_addr_reg[6+:`LG_QUEUE_W];
    wire [5:0] write_offset = aw_addr_reg[5:0];
    wire [`LG_QS_W-1:0] write_queue_state = q_state[write_queue*`LG_QS_W+:`LG_QS_W];
    // Jobs of a queue in ERROR may still write records, so its rings stay
    // closed until both job slots are free
    wire write_ring_open = ((write_queue_state == `LG_QS_IDLE) ||
        (write_queue_state == `LG_QS_ERROR) || (write_queue_state == `LG_QS_ABORTED)) &&
        (q_job_busy[write_queue*2+:2] == 2'b00);
    wire [`LG_QC_W-1:0] write_qc = w_data_reg[`LG_QC_W-1:0];
    wire [`LG_TC_W-1:0] write_tc = w_data_reg[8+:`LG_TC_W];

    wire write_global = !write_in_queue && global_mapped(aw_addr_reg);
    wire write_queue_hit = write_in_queue && queue_mapped(write_offset);

    // A write waits one cycle after a queue command, so the legality checks
    // see the state that the command produced.
    wire write_exec = aw_full_reg && w_full_reg && !b_valid_reg && !q_cmd_valid_reg;

    reg write_error;
    always @(*) begin
        write_error = 1'b0;
        if (!write_global && !write_queue_hit) begin
            write_error = 1'b1;
        end else if (w_strb_reg != {(DW / 8) {1'b1}}) begin
            write_error = 1'b1;
        end else if (write_global) begin
            if (global_read_only(aw_addr_reg)) begin
                write_error = 1'b1;
            end else if ((aw_addr_reg == `LG_REG_TBL_CMD) && cmd_pending_reg) begin
                write_error = 1'b1;
            end
        end else begin
            if (queue_read_only(write_offset)) begin
                write_error = 1'b1;
            end else if (queue_ring_reg(write_offset) && !write_ring_open) begin
                write_error = 1'b1;
            end else if ((write_offset == `LG_REG_Q_CMD) && !queue_cmd_legal(
                    write_queue_state, write_qc
                )) begin
                write_error = 1'b1;
            end else if ((write_offset == `LG_REG_Q_WEIGHT) && (w_data_reg[3:0] == 4'd0)) begin
                write_error = 1'b1;
            end
        end
    end

    wire write_ok = write_exec && !write_error;
    wire write_g = write_ok && write_global;
    wire write_q = write_ok && write_queue_hit;

    // AXI write channels
    assign s_axil_awready = !aw_full_reg;
    assign s_axil_wready  = !w_full_reg;
    assign s_axil_bvalid  = b_valid_reg;
    assign s_axil_bresp   = b_resp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            b_valid_reg <= 1'b0;
            b_resp_reg  <= `LG_AXI_RESP_OKAY;
        end else begin
            if (s_axil_awvalid && !aw_full_reg) begin
                aw_full_reg <= 1'b1;
            end else if (write_exec) begin
                aw_full_reg <= 1'b0;
            end

            if (s_axil_wvalid && !w_full_reg) begin
                w_full_reg <= 1'b1;
            end else if (write_exec) begin
                w_full_reg <= 1'b0;
            end

            if (write_exec) begin
                b_valid_reg <= 1'b1;
                b_resp_reg  <= write_error ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
            end else if (s_axil_bready) begin
                b_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (s_axil_awvalid && !aw_full_reg) begin
            aw_addr_reg <= s_axil_awaddr;
        end
        if (s_axil_wvalid && !w_full_reg) begin
            w_data_reg <= s_axil_wdata;
            w_strb_reg <= s_axil_wstrb;
        end
    end

    // Interrupts
    wire [`LG_IRQ_W-1:0] irq_set = {
        abort_done_valid, retire_valid, tbl_cmd_done, q_err_pulse, q_comp_pulse
    };
    wire [`LG_IRQ_W-1:0] irq_clear =
        (write_g && (aw_addr_reg == `LG_REG_IRQ_STATUS)) ? w_data_reg[`LG_IRQ_W-1:0] :
        {`LG_IRQ_W{1'b0}};

    wire [`LG_NUM_TABLES-1:0] retired_set =
        retire_valid ? ({{(`LG_NUM_TABLES - 1) {1'b0}}, 1'b1} << retire_table) :
        {`LG_NUM_TABLES{1'b0}};
    wire [`LG_NUM_TABLES-1:0] retired_clear = {
        (write_g && (aw_addr_reg == `LG_REG_RETIRED_HI)) ? w_data_reg : {DW{1'b0}},
        (write_g && (aw_addr_reg == `LG_REG_RETIRED_LO)) ? w_data_reg : {DW{1'b0}}
    };

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= {`LG_IRQ_W{1'b0}};
            irq_enable_reg <= {`LG_IRQ_W{1'b0}};
            irq_reg        <= 1'b0;
            retired_reg    <= {`LG_NUM_TABLES{1'b0}};
        end else begin
            irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
            if (write_g && (aw_addr_reg == `LG_REG_IRQ_ENABLE)) begin
                irq_enable_reg <= w_data_reg[`LG_IRQ_W-1:0];
            end
            irq_reg     <= |(irq_status_reg & irq_enable_reg);
            retired_reg <= (retired_reg & ~retired_clear) | retired_set;
        end
    end

    assign irq = irq_reg;

    // Table staging registers
    always @(posedge clk) begin
        if (!rst_n) begin
            stage_base_reg   <= {`LG_ADDR_W{1'b0}};
            stage_rows_reg   <= {`LG_ROWS_W{1'b0}};
            stage_dim_reg    <= {`LG_DIM_W{1'b0}};
            stage_fmt_reg    <= {`LG_FMT_W{1'b0}};
            stage_cache_reg  <= 1'b0;
            stage_stride_reg <= {`LG_ROW_W{1'b0}};
            stage_gen_reg    <= {`LG_GEN_W{1'b0}};
            inv_first_reg    <= {`LG_ROW_W{1'b0}};
            inv_count_reg    <= {`LG_ROWS_W{1'b0}};
            tbl_sel_reg      <= {`LG_TABLE_W{1'b0}};
        end else if (write_g) begin
            case (aw_addr_reg)
                `LG_REG_TBL_BASE_LO:  stage_base_reg[31:0] <= w_data_reg;
                `LG_REG_TBL_BASE_HI:  stage_base_reg[63:32] <= w_data_reg;
                `LG_REG_TBL_ROWS_LO:  stage_rows_reg[31:0] <= w_data_reg;
                `LG_REG_TBL_ROWS_HI:  stage_rows_reg[32] <= w_data_reg[0];
                `LG_REG_TBL_DIM:      stage_dim_reg <= w_data_reg[`LG_DIM_W-1:0];
                `LG_REG_TBL_FMT: begin
                    stage_fmt_reg   <= w_data_reg[`LG_FMT_W-1:0];
                    stage_cache_reg <= w_data_reg[8];
                end
                `LG_REG_TBL_STRIDE:   stage_stride_reg <= w_data_reg;
                `LG_REG_TBL_GEN:      stage_gen_reg <= w_data_reg[`LG_GEN_W-1:0];
                `LG_REG_INV_FIRST:    inv_first_reg <= w_data_reg;
                `LG_REG_INV_COUNT_LO: inv_count_reg[31:0] <= w_data_reg;
                `LG_REG_INV_COUNT_HI: inv_count_reg[32] <= w_data_reg[0];
                `LG_REG_TBL_SEL:      tbl_sel_reg <= w_data_reg[`LG_TABLE_W-1:0];
                default:              ;
            endcase
        end
    end

    // Table commands
    wire cmd_start = write_g && (aw_addr_reg == `LG_REG_TBL_CMD) && (write_tc != `LG_TC_NONE);

    always @(posedge clk) begin
        if (!rst_n) begin
            cmd_pending_reg <= 1'b0;
            cmd_valid_reg   <= 1'b0;
            cmd_op_reg      <= `LG_TC_NONE;
            cmd_table_reg   <= {`LG_TABLE_W{1'b0}};
            stat_result_reg <= `LG_TR_OK;
            stat_table_reg  <= {`LG_TABLE_W{1'b0}};
        end else begin
            cmd_valid_reg <= cmd_start;
            if (cmd_start) begin
                cmd_pending_reg <= 1'b1;
                cmd_op_reg      <= write_tc;
                cmd_table_reg   <= w_data_reg[`LG_TABLE_W-1:0];
            end else if (tbl_cmd_done) begin
                cmd_pending_reg <= 1'b0;
                stat_result_reg <= tbl_cmd_result;
                stat_table_reg  <= cmd_table_reg;
            end
        end
    end

    assign tbl_cmd_valid                          = cmd_valid_reg;
    assign tbl_cmd_op                             = cmd_op_reg;
    assign tbl_cmd_table                          = cmd_table_reg;
    assign tbl_cmd_first                          = inv_first_reg;
    assign tbl_cmd_count                          = inv_count_reg;

    assign tbl_cmd_desc[`LG_TD_BASE+:`LG_ADDR_W]  = stage_base_reg;
    assign tbl_cmd_desc[`LG_TD_ROWS+:`LG_ROWS_W]  = stage_rows_reg;
    assign tbl_cmd_desc[`LG_TD_DIM+:`LG_DIM_W]    = stage_dim_reg;
    assign tbl_cmd_desc[`LG_TD_FMT+:`LG_FMT_W]    = stage_fmt_reg;
    assign tbl_cmd_desc[`LG_TD_STRIDE+:`LG_ROW_W] = stage_stride_reg;
    assign tbl_cmd_desc[`LG_TD_CACHE]             = stage_cache_reg;
    assign tbl_cmd_desc[`LG_TD_GEN+:`LG_GEN_W]    = stage_gen_reg;

    // Queue registers
    always @(posedge clk) begin
        if (!rst_n) begin
            for (q = 0; q < NQ; q = q + 1) begin
                sq_base_lo_reg[q] <= 25'd0;
                sq_base_hi_reg[q] <= 32'd0;
                sq_size_reg[q]    <= 4'd0;
                sq_tail_reg[q]    <= 16'd0;
                cq_base_lo_reg[q] <= 27'd0;
                cq_base_hi_reg[q] <= 32'd0;
                cq_size_reg[q]    <= 4'd0;
                cq_head_reg[q]    <= 16'd0;
                weight_reg[q]     <= 4'd1;
            end
            sq_reset_reg    <= {NQ{1'b0}};
            cq_reset_reg    <= {NQ{1'b0}};
            q_cmd_valid_reg <= 1'b0;
            q_cmd_queue_reg <= {`LG_QUEUE_W{1'b0}};
            q_cmd_op_reg    <= `LG_QC_NONE;
        end else begin
            sq_reset_reg    <= {NQ{1'b0}};
            cq_reset_reg    <= {NQ{1'b0}};
            q_cmd_valid_reg <= 1'b0;
            if (write_q) begin
                case (write_offset)
                    `LG_REG_Q_SQ_BASE_LO: sq_base_lo_reg[write_queue] <= w_data_reg[31:7];
                    `LG_REG_Q_SQ_BASE_HI: sq_base_hi_reg[write_queue] <= w_data_reg;
                    `LG_REG_Q_SQ_SIZE: begin
                        sq_size_reg[write_queue]  <= w_data_reg[3:0];
                        sq_tail_reg[write_queue]  <= 16'd0;
                        sq_reset_reg[write_queue] <= 1'b1;
                    end
                    `LG_REG_Q_SQ_TAIL:    sq_tail_reg[write_queue] <= w_data_reg[15:0];
                    `LG_REG_Q_CQ_BASE_LO: cq_base_lo_reg[write_queue] <= w_data_reg[31:5];
                    `LG_REG_Q_CQ_BASE_HI: cq_base_hi_reg[write_queue] <= w_data_reg;
                    `LG_REG_Q_CQ_SIZE: begin
                        cq_size_reg[write_queue]  <= w_data_reg[3:0];
                        cq_head_reg[write_queue]  <= 16'd0;
                        cq_reset_reg[write_queue] <= 1'b1;
                    end
                    `LG_REG_Q_CQ_HEAD:    cq_head_reg[write_queue] <= w_data_reg[15:0];
                    `LG_REG_Q_CMD: begin
                        q_cmd_valid_reg <= 1'b1;
                        q_cmd_queue_reg <= write_queue;
                        q_cmd_op_reg    <= write_qc;
                    end
                    `LG_REG_Q_WEIGHT:     weight_reg[write_queue] <= w_data_reg[3:0];
                    default:              ;
                endcase
            end
        end
    end

    assign q_sq_reset  = sq_reset_reg;
    assign q_cq_reset  = cq_reset_reg;
    assign q_cmd_valid = q_cmd_valid_reg;
    assign q_cmd_queue = q_cmd_queue_reg;
    assign q_cmd_op    = q_cmd_op_reg;

    genvar g;
    generate
        for (g = 0; g < NQ; g = g + 1) begin : g_cfg
            wire [`LG_QCFG_W-1:0] cfg;
            assign cfg[`LG_QCFG_SQ_BASE+:64]       = {sq_base_hi_reg[g], sq_base_lo_reg[g], 7'd0};
            assign cfg[`LG_QCFG_SQ_LOG2+:5]        = {1'b0, sq_size_reg[g]};
            assign cfg[`LG_QCFG_SQ_TAIL+:16]       = sq_tail_reg[g];
            assign cfg[`LG_QCFG_CQ_BASE+:64]       = {cq_base_hi_reg[g], cq_base_lo_reg[g], 5'd0};
            assign cfg[`LG_QCFG_CQ_LOG2+:5]        = {1'b0, cq_size_reg[g]};
            assign cfg[`LG_QCFG_CQ_HEAD+:16]       = cq_head_reg[g];
            assign cfg[`LG_QCFG_WEIGHT+:4]         = weight_reg[g];
            assign q_cfg[g*`LG_QCFG_W+:`LG_QCFG_W] = cfg;
        end
    endgenerate

    // Descriptor store
    lg_regs_tables u_tables (
        .clk        (clk),
        .rst_n      (rst_n),
        .adm_valid  (adm_valid),
        .adm_table  (adm_table),
        .adm_slot   (adm_slot),
        .adm_defined(adm_defined),
        .adm_desc   (adm_desc),
        .rel_valid  (rel_valid),
        .rel_table  (rel_table),
        .rel_slot   (rel_slot),
        .wr_valid   (tbl_wr_valid),
        .wr_table   (tbl_wr_table),
        .wr_slot    (tbl_wr_slot),
        .wr_desc    (tbl_wr_desc),
        .flip_valid (tbl_flip_valid),
        .flip_table (tbl_flip_table),
        .tbl_live   (tbl_live),
        .tbl_defined(tbl_defined),
        .tbl_refcnt (tbl_refcnt),
        .tbl_gens   (tbl_gens)
    );

    // Read decode
    wire read_in_queue = (ar_addr_reg >= `LG_REG_QUEUE_BASE) && (ar_addr_reg < QUEUE_END);
    wire [`LG_QUEUE_W-1:0] read_queue = ar_addr_reg[6+:`LG_QUEUE_W];
    wire [5:0] read_offset = ar_addr_reg[5:0];
    wire read_exec = ar_full_reg && (!r_valid_reg || s_axil_rready);

    wire [`LG_TABLE_W:0] sel_slot0 = {tbl_sel_reg, 1'b0};
    wire [`LG_TABLE_W:0] sel_slot1 = {tbl_sel_reg, 1'b1};
    wire [1:0] read_jobs = q_job_busy[read_queue*2+:2];
    wire cap_cache = (`LG_HAS_CACHE != 0);
    wire cap_update = (`LG_HAS_UPDATE != 0) && upd_present;

    reg [DW-1:0] read_data;
    reg read_error;
    always @(*) begin
        read_data  = {DW{1'b0}};
        read_error = 1'b0;
        if (read_in_queue) begin
            case (read_offset)
                `LG_REG_Q_SQ_BASE_LO: read_data = {sq_base_lo_reg[read_queue], 7'd0};
                `LG_REG_Q_SQ_BASE_HI: read_data = sq_base_hi_reg[read_queue];
                `LG_REG_Q_SQ_SIZE:    read_data[3:0] = sq_size_reg[read_queue];
                `LG_REG_Q_SQ_TAIL:    read_data[15:0] = sq_tail_reg[read_queue];
                `LG_REG_Q_SQ_HEAD:    read_data[15:0] = q_sq_head[read_queue*16+:16];
                `LG_REG_Q_CQ_BASE_LO: read_data = {cq_base_lo_reg[read_queue], 5'd0};
                `LG_REG_Q_CQ_BASE_HI: read_data = cq_base_hi_reg[read_queue];
                `LG_REG_Q_CQ_SIZE:    read_data[3:0] = cq_size_reg[read_queue];
                `LG_REG_Q_CQ_TAIL:    read_data[15:0] = q_cq_tail[read_queue*16+:16];
                `LG_REG_Q_CQ_HEAD:    read_data[15:0] = cq_head_reg[read_queue];
                `LG_REG_Q_CMD:        read_data = {DW{1'b0}};
                `LG_REG_Q_STATUS: begin
                    read_data[`LG_QS_W-1:0] = q_state[read_queue*`LG_QS_W+:`LG_QS_W];
                    read_data[4]            = q_quiet[read_queue];
                    read_data[6:5]          = read_jobs;
                    read_data[15:8]         = q_err_cause[read_queue*8+:8];
                end
                `LG_REG_Q_WEIGHT:     read_data[3:0] = weight_reg[read_queue];
                default:              read_error = 1'b1;
            endcase
        end else begin
            case (ar_addr_reg)
                `LG_REG_ID:           read_data = `LG_ID_VALUE;
                `LG_REG_CAPS:         read_data = CAPS_VALUE | {30'd0, cap_update, cap_cache};
                `LG_REG_STATUS: begin
                    read_data[0] = trk_init_done && fetch_init_done;
                    read_data[1] = !(|q_job_busy);
                end
                `LG_REG_IRQ_STATUS:   read_data[`LG_IRQ_W-1:0] = irq_status_reg;
                `LG_REG_IRQ_ENABLE:   read_data[`LG_IRQ_W-1:0] = irq_enable_reg;
                `LG_REG_RETIRED_LO:   read_data = retired_reg[31:0];
                `LG_REG_RETIRED_HI:   read_data = retired_reg[63:32];
                `LG_REG_TBL_BASE_LO:  read_data = stage_base_reg[31:0];
                `LG_REG_TBL_BASE_HI:  read_data = stage_base_reg[63:32];
                `LG_REG_TBL_ROWS_LO:  read_data = stage_rows_reg[31:0];
                `LG_REG_TBL_ROWS_HI:  read_data[0] = stage_rows_reg[32];
                `LG_REG_TBL_DIM:      read_data[`LG_DIM_W-1:0] = stage_dim_reg;
                `LG_REG_TBL_FMT: begin
                    read_data[`LG_FMT_W-1:0] = stage_fmt_reg;
                    read_data[8]             = stage_cache_reg;
                end
                `LG_REG_TBL_STRIDE:   read_data = stage_stride_reg;
                `LG_REG_TBL_GEN:      read_data[`LG_GEN_W-1:0] = stage_gen_reg;
                `LG_REG_INV_FIRST:    read_data = inv_first_reg;
                `LG_REG_INV_COUNT_LO: read_data = inv_count_reg[31:0];
                `LG_REG_INV_COUNT_HI: read_data[0] = inv_count_reg[32];
                `LG_REG_TBL_CMD:      read_data = {DW{1'b0}};
                `LG_REG_TBL_CMD_STAT: begin
                    read_data[0]              = cmd_pending_reg;
                    read_data[4+:`LG_TR_W]    = stat_result_reg;
                    read_data[8+:`LG_TABLE_W] = stat_table_reg;
                end
                `LG_REG_TBL_SEL:      read_data[`LG_TABLE_W-1:0] = tbl_sel_reg;
                `LG_REG_TBL_INFO: begin
                    read_data[0] = tbl_live[tbl_sel_reg];
                    read_data[1] = tbl_defined[sel_slot0];
                    read_data[2] = tbl_defined[sel_slot1];
                    read_data[3] = tbl_retiring[tbl_sel_reg];
                end
                `LG_REG_TBL_REFCNT: begin
                    read_data[0+:`LG_REFCNT_W]  = tbl_refcnt[sel_slot0*`LG_REFCNT_W+:`LG_REFCNT_W];
                    read_data[16+:`LG_REFCNT_W] = tbl_refcnt[sel_slot1*`LG_REFCNT_W+:`LG_REFCNT_W];
                end
                `LG_REG_TBL_GENS: begin
                    read_data[15:0]  = tbl_gens[sel_slot0*`LG_GEN_W+:`LG_GEN_W];
                    read_data[31:16] = tbl_gens[sel_slot1*`LG_GEN_W+:`LG_GEN_W];
                end
                default:              read_error = 1'b1;
            endcase
        end
    end

    // AXI read channels
    assign s_axil_arready = !ar_full_reg;
    assign s_axil_rvalid  = r_valid_reg;
    assign s_axil_rdata   = r_data_reg;
    assign s_axil_rresp   = r_resp_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_full_reg <= 1'b0;
            r_valid_reg <= 1'b0;
            r_data_reg  <= {DW{1'b0}};
            r_resp_reg  <= `LG_AXI_RESP_OKAY;
        end else begin
            if (s_axil_arvalid && !ar_full_reg) begin
                ar_full_reg <= 1'b1;
            end else if (read_exec) begin
                ar_full_reg <= 1'b0;
            end

            if (read_exec) begin
                r_valid_reg <= 1'b1;
                r_data_reg  <= read_data;
                r_resp_reg  <= read_error ? `LG_AXI_RESP_SLVERR : `LG_AXI_RESP_OKAY;
            end else if (s_axil_rready) begin
                r_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (s_axil_arvalid && !ar_full_reg) begin
            ar_addr_reg <= s_axil_araddr;
        end
    end

    // AWPROT and ARPROT carry no meaning here
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_prot = ^{s_axil_awprot, s_axil_arprot};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
