// Synchronous FIFO in flops, first-word fall-through
module lg_fifo #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] count
);

    // Storage is a flat register rather than an array, so that synthesis
    // never infers a memory and the flow's memory size limit does not apply
    reg  [WIDTH*DEPTH-1:0] store_reg;
    reg  [     ADDR_W-1:0] wr_ptr_reg;
    reg  [     ADDR_W-1:0] rd_ptr_reg;
    reg  [       ADDR_W:0] count_reg;

    wire                   push = s_valid && s_ready;
    wire                   pop = m_valid && m_ready;

    assign s_ready = (count_reg != DEPTH[ADDR_W:0]);
    assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
    assign m_data  = store_reg[rd_ptr_reg*WIDTH+:WIDTH];
    assign count   = count_reg;

    always @(posedge clk) begin
        if (push) begin
            store_reg[wr_ptr_reg*WIDTH+:WIDTH] <= s_data;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_ptr_reg <= {ADDR_W{1'b0}};
            rd_ptr_reg <= {ADDR_W{1'b0}};
            count_reg  <= {(ADDR_W + 1) {1'b0}};
        end else begin
            if (push) begin
                wr_ptr_reg <= (wr_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1 && DEPTH != (1 << ADDR_W))
                              ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= (rd_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1 && DEPTH != (1 << ADDR_W))
                              ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
            end
            case ({
                push, pop
            })
                2'b10:   count_reg <= count_reg + 1'b1;
                2'b01:   count_reg <= count_reg - 1'b1;
                default: count_reg <= count_reg;
            endcase
        end
    end

endmodule
