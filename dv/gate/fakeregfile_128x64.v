// Behavioral model of the ASAP7 fakeregfile_128x64 macro for gate-level runs
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

    reg     [63:0] mem     [0:127];
    integer        word;

    // Read port. A read of the word written on the same edge returns the old
    // data, because both ports sample on the same clock.
    always @(posedge rclk) begin
        if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
            rdata_out <= mem[raddr_in];
        end else if (ren_in !== 1'b0) begin
            rdata_out <= {64{1'bx}};
        end
    end

    // Write port with a bit mask; unknown mask bits leave unknown bits
    always @(posedge wclk) begin
        if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
            mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
        end else if (wen_in !== 1'b0) begin
            if (^waddr_in === 1'bx) begin
                for (word = 0; word < 128; word = word + 1) mem[word] <= {64{1'bx}};
            end else begin
                mem[waddr_in] <= {64{1'bx}};
            end
        end
    end

endmodule
