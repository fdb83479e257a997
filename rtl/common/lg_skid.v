// Two-entry skid buffer that registers both valid and ready
module lg_skid #(
    parameter WIDTH      = 8,
    parameter RESET_DATA = 0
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

    reg             main_valid_reg;
    reg [WIDTH-1:0] main_data_reg;
    reg             skid_valid_reg;
    reg [WIDTH-1:0] skid_data_reg;

    assign s_ready = !skid_valid_reg;
    assign m_valid = main_valid_reg;
    assign m_data  = main_data_reg;

    wire push = s_valid && s_ready;
    wire pop = main_valid_reg && m_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            main_valid_reg <= 1'b0;
            skid_valid_reg <= 1'b0;
        end else begin
            if (pop || !main_valid_reg) begin
                main_valid_reg <= skid_valid_reg || push;
                skid_valid_reg <= 1'b0;
            end else if (push) begin
                skid_valid_reg <= 1'b1;
            end
        end
    end

    // Data path. With RESET_DATA the output word is cleared in reset and
    // changes only when a word is taken, so a port address never shows X.
    always @(posedge clk) begin
        if (RESET_DATA && !rst_n) begin
            main_data_reg <= {WIDTH{1'b0}};
        end else if ((pop || !main_valid_reg) && (!RESET_DATA || skid_valid_reg || push)) begin
            main_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
        end else if (push) begin
            skid_data_reg <= s_data;
        end
    end

endmodule
