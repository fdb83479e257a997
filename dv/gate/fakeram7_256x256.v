// Behavioral model of the ASAP7 fakeram7_256x256 macro for gate-level runs
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

    // Words and the read data start unknown. The read data holds while the
    // macro is idle, and a write leaves it unknown, because the Liberty model
    // gives no read during a write.
    reg     [255:0] mem     [0:255];
    integer         word;

    always @(posedge clk) begin
        if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
            rd_out <= mem[addr_in];
        end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
            mem[addr_in] <= wd_in;
            rd_out <= {256{1'bx}};
        end else if (ce_in !== 1'b0) begin
            // An unknown enable or address may have written any word
            if (we_in !== 1'b0) begin
                if (^addr_in === 1'bx) begin
                    for (word = 0; word < 256; word = word + 1) mem[word] <= {256{1'bx}};
                end else begin
                    mem[addr_in] <= {256{1'bx}};
                end
            end
            rd_out <= {256{1'bx}};
        end
    end

endmodule
