// Vector testbench for the iterative units: reciprocal, divider, square root
module tb_fp_iter;

    // OP 0 reciprocal of a count, 1 divide, 2 square root
    parameter int OP = 0;
    localparam int MAX_CYCLES = 40;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;
    logic        start = 1'b0;
    logic [31:0] in_a = '0;
    logic [31:0] in_b = '0;
    logic        busy;
    logic        done;
    logic [31:0] out_result;

    always #5 clk = ~clk;

    if (OP == 0) begin : g_recip
        lg_fp_recip u_dut (
            .clk      (clk),
            .rst_n    (rst_n),
            .start    (start),
            .in_count (in_a[16:0]),
            .busy     (busy),
            .done     (done),
            .out_recip(out_result)
        );
    end else if (OP == 1) begin : g_div
        lg_fp_div u_dut (
            .clk         (clk),
            .rst_n       (rst_n),
            .start       (start),
            .in_a        (in_a),
            .in_b        (in_b),
            .busy        (busy),
            .done        (done),
            .out_quotient(out_result)
        );
    end else begin : g_sqrt
        lg_fp_sqrt u_dut (
            .clk     (clk),
            .rst_n   (rst_n),
            .start   (start),
            .in_a    (in_a),
            .busy    (busy),
            .done    (done),
            .out_root(out_result)
        );
    end

    longint checked = 0;
    longint errors = 0;
    int     first_latency = -1;

    // Start one division and wait for done, with a second start while busy
    task automatic run_one(input logic [31:0] a, input logic [31:0] b, input logic [31:0] expected);
        int cycles;
        @(negedge clk);
        if (busy) begin
            $display("ERROR: busy before start");
            errors++;
        end
        start = 1'b1;
        in_a  = a;
        in_b  = b;
        @(negedge clk);
        start = 1'b1;
        in_a  = ~a;
        in_b  = ~b;
        cycles   = 1;
        while (!done && cycles < MAX_CYCLES) begin
            if (!busy) begin
                $display("ERROR: busy low before done for %h %h", a, b);
                errors++;
            end
            @(negedge clk);
            start  = 1'b0;
            cycles++;
        end
        if (!done) begin
            $display("ERROR: no done for %h %h", a, b);
            errors++;
        end else begin
            if (first_latency < 0) begin
                first_latency = cycles;
            end else if (cycles != first_latency) begin
                $display("ERROR: latency %0d, earlier %0d", cycles, first_latency);
                errors++;
            end
            if (out_result !== expected) begin
                if (errors < 20) begin
                    $display("ERROR: %h %h: got %h expected %h", a, b, out_result, expected);
                end
                errors++;
            end
            @(negedge clk);
            if (done) begin
                $display("ERROR: done longer than one cycle for %h %h", a, b);
                errors++;
            end
            if (out_result !== expected) begin
                $display("ERROR: result not held for %h %h", a, b);
                errors++;
            end
        end
        checked++;
    endtask

    initial begin
        string       path;
        string       name;
        int          fd;
        int          fields;
        int          stride;
        longint      line = 0;
        logic [31:0] a;
        logic [31:0] b;
        logic [31:0] expected;

        if (!$value$plusargs("vectors=%s", path)) begin
            $fatal(1, "no +vectors= given");
        end
        if (!$value$plusargs("stride=%d", stride)) begin
            stride = 1;
        end
        fd = $fopen(path, "r");
        if (fd == 0) begin
            $fatal(1, "cannot open %s", path);
        end
        repeat (3) @(negedge clk);
        rst_n = 1'b1;

        while (!$feof(fd)) begin
            fields = $fscanf(fd, "%h %h %h\n", a, b, expected);
            if (fields != 3) begin
                break;
            end
            if ((line % stride) == 0) begin
                run_one(a, b, expected);
            end
            line++;

            // Reset in mid-division, then a start in the first cycle after it
            if (line == 100) begin
                @(negedge clk);
                start = 1'b1;
                in_a  = 32'h3;
                in_b  = 32'h3;
                repeat (5) @(negedge clk);
                start    = 1'b0;
                rst_n    = 1'b0;
                repeat (2) @(negedge clk);
                if (busy || done) begin
                    $display("ERROR: busy or done during reset");
                    errors++;
                end
                rst_n = 1'b1;
                start = 1'b1;
                in_a  = (OP == 0) ? 32'd5 : 32'h40A00000;
                in_b  = 32'h40A00000;
                @(negedge clk);
                start = 1'b0;
                for (int wait_cycles = 0; wait_cycles < MAX_CYCLES && !done; wait_cycles++) begin
                    @(negedge clk);
                end
                // 1/5, 5/5 and sqrt(5)
                if (!done || out_result !== ((OP == 0) ? 32'h3E4CCCCD : (OP == 1) ? 32'h3F800000 :
                                                                          32'h400F1BBD)) begin
                    $display("ERROR: first operation after reset gave %h", out_result);
                    errors++;
                end
                checked++;
            end
        end

        name = (OP == 0) ? "lg_fp_recip" : (OP == 1) ? "lg_fp_div" : "lg_fp_sqrt";
        $display("%s: %0d checked, latency %0d, %0d errors", name, checked, first_latency, errors);
        if (errors != 0 || checked == 0) begin
            $fatal(1, "FAIL");
        end
        $finish;
    end

endmodule
