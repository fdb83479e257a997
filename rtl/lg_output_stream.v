`include "lg_defines.vh"

// Stream packet buffer. Beats are written into a RAM of DEPTH beats and read
// out through a two-entry flop FIFO that drives the port. lg_output reserves
// room for a whole packet before it reads the packet out of its lane, so a
// stalled sink holds the packet here and never holds the lane.
module lg_output_stream #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

    localparam [ADDR_W:0] FULL = DEPTH;

    reg  [ADDR_W-1:0] wr_ptr_reg;
    reg  [ADDR_W-1:0] rd_ptr_reg;
    reg  [  ADDR_W:0] count_reg;
    reg               read_valid_reg;

    wire [ WIDTH-1:0] ram_data;
    wire [       1:0] out_count;
    wire              out_ready;

    wire              push = s_valid && s_ready;

    // A read is started only when the output FIFO has room for it and for
    // the read already under way
    wire [       1:0] out_held = out_count + {1'b0, read_valid_reg};
    wire              read_go = (count_reg != {(ADDR_W + 1) {1'b0}}) && (out_held < 2'd2);

    assign s_ready = (count_reg != FULL);

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg     <= {ADDR_W{1'b0}};
            rd_ptr_reg     <= {ADDR_W{1'b0}};
            count_reg      <= {(ADDR_W + 1) {1'b0}};
            read_valid_reg <= 1'b0;
        end else begin
            if (push) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (read_go) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
            count_reg      <= count_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, read_go};
            read_valid_reg <= read_go;
        end
    end

    lg_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W),
        .GROUPS(1)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_mask(1'b1),
        .wr_addr(wr_ptr_reg),
        .wr_data(s_data),
        .rd_en  (read_go),
        .rd_addr(rd_ptr_reg),
        .rd_data(ram_data)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // Room is checked before each read, so the FIFO always takes the beat
    wire out_ready_unused = out_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    lg_fifo #(
        .WIDTH (WIDTH),
        .DEPTH (2),
        .ADDR_W(1)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(read_valid_reg),
        .s_ready(out_ready),
        .s_data (ram_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .count  (out_count)
    );

endmodule
