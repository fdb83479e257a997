// Vector testbench for the pipelined FP32 adder and multiplier
module tb_fp_pipe;

    // OP 0 adder, 1 multiplier, 2 and 3 the same cores with random stalls
    parameter int OP = 0;
    localparam bit IS_ADD = (OP == 0 || OP == 2);
    localparam bit STALLS = (OP >= 2);
    localparam int LATENCY = IS_ADD ? 4 : 3;

    logic        clk = 1'b0;
    logic        rst_n = 1'b0;
    logic        enable = 1'b1;
    logic        in_valid = 1'b0;
    logic [31:0] in_a = '0;
    logic [31:0] in_b = '0;
    logic        out_valid;
    logic [31:0] out_result;

    always #5 clk = ~clk;

    if (OP == 0) begin : g_add
        lg_fp_add u_dut (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (in_valid),
            .in_a     (in_a),
            .in_b     (in_b),
            .out_valid(out_valid),
            .out_sum  (out_result)
        );
    end else if (OP == 1) begin : g_mul
        lg_fp_mul u_dut (
            .clk        (clk),
            .rst_n      (rst_n),
            .in_valid   (in_valid),
            .in_a       (in_a),
            .in_b       (in_b),
            .out_valid  (out_valid),
            .out_product(out_result)
        );
    end else if (OP == 2) begin : g_add_pipe
        lg_fp_add_pipe u_dut (
            .clk      (clk),
            .rst_n    (rst_n),
            .enable   (enable),
            .in_valid (in_valid),
            .in_a     (in_a),
            .in_b     (in_b),
            .out_valid(out_valid),
            .out_sum  (out_result)
        );
    end else begin : g_mul_pipe
        lg_fp_mul_pipe u_dut (
            .clk        (clk),
            .rst_n      (rst_n),
            .enable     (enable),
            .in_valid   (in_valid),
            .in_a       (in_a),
            .in_b       (in_b),
            .out_valid  (out_valid),
            .out_product(out_result)
        );
    end

    // Expected results in issue order, stamped with the enabled-edge count
    typedef struct {
        logic [31:0] a;
        logic [31:0] b;
        logic [31:0] expected;
        longint      step;
    } item_t;

    item_t  pending[$];
    longint step = 0;
    longint checked = 0;
    longint errors = 0;
    longint dropped = 0;
    bit     in_reset = 1'b1;
    int     reset_edges = 0;

    // A result is taken at an edge where the pipeline moves
    always @(posedge clk) begin
        reset_edges <= rst_n ? 0 : reset_edges + 1;
        if (enable) begin
            step <= step + 1;
        end
        if (in_reset) begin
            if (reset_edges > 0 && out_valid) begin
                $display("ERROR: out_valid asserted during reset");
                errors++;
            end
        end else if (enable && out_valid) begin
            if (pending.size() == 0) begin
                $display("ERROR: unexpected out_valid at step %0d", step);
                errors++;
            end else begin
                item_t item;
                item = pending.pop_front();
                if (step != item.step + LATENCY) begin
                    $display("ERROR: latency %0d for %h %h", step - item.step, item.a, item.b);
                    errors++;
                end
                if (out_result !== item.expected) begin
                    if (errors < 20) begin
                        $display("ERROR: %h op %h: got %h expected %h", item.a, item.b,
                                 out_result, item.expected);
                    end
                    errors++;
                end
                checked++;
            end
        end else if (enable && pending.size() != 0 && step > pending[0].step + LATENCY) begin
            $display("ERROR: missing result for %h %h", pending[0].a, pending[0].b);
            errors++;
            void'(pending.pop_front());
        end
    end

    // Drive one cycle and report whether the pipeline moved at its edge
    task automatic cycle_once(output bit moved);
        enable = STALLS ? (($urandom % 4) != 0) : 1'b1;
        moved  = enable;
        @(negedge clk);
    endtask

    // Inputs offered during reset must be dropped
    task automatic reset_pipe();
        bit moved;
        @(negedge clk);
        rst_n    = 1'b0;
        in_reset = 1'b1;
        dropped += pending.size();
        pending.delete();
        repeat (3) begin
            in_valid = 1'b1;
            in_a     = $urandom;
            in_b     = $urandom;
            cycle_once(moved);
        end
        in_valid = 1'b0;
        rst_n    = 1'b1;
        in_reset = 1'b0;
    endtask

    initial begin
        string       path;
        string       name;
        int          fd;
        int          fields;
        int          idle_percent;
        int          reset_at;
        longint      issued = 0;
        bit          moved;
        logic [31:0] a;
        logic [31:0] b;
        logic [31:0] expected;

        if (!$value$plusargs("vectors=%s", path)) begin
            $fatal(1, "no +vectors= given");
        end
        if (!$value$plusargs("idle=%d", idle_percent)) begin
            idle_percent = 20;
        end
        if (!$value$plusargs("reset_at=%d", reset_at)) begin
            reset_at = 1000;
        end
        fd = $fopen(path, "r");
        if (fd == 0) begin
            $fatal(1, "cannot open %s", path);
        end

        reset_pipe();
        while (!$feof(fd)) begin
            fields = $fscanf(fd, "%h %h %h\n", a, b, expected);
            if (fields != 3) begin
                break;
            end

            // Reset in mid-traffic, then an input in the first cycle after it
            if (issued == reset_at) begin
                reset_pipe();
            end else begin
                while (($urandom % 100) < idle_percent) begin
                    in_valid = 1'b0;
                    in_a     = $urandom;
                    in_b     = $urandom;
                    cycle_once(moved);
                end
            end

            // Hold the input until an edge takes it
            in_valid = 1'b1;
            in_a     = a;
            in_b     = b;
            moved    = 1'b0;
            while (!moved) begin
                cycle_once(moved);
            end
            pending.push_back('{a, b, expected, step - 1});
            issued++;
        end
        in_valid = 1'b0;
        repeat (4 * LATENCY + 8) cycle_once(moved);

        if (pending.size() != 0) begin
            $display("ERROR: %0d results never came", pending.size());
            errors++;
        end
        if (checked + dropped != issued) begin
            $display("ERROR: checked %0d and dropped %0d of %0d", checked, dropped, issued);
            errors++;
        end
        name = IS_ADD ? "lg_fp_add" : "lg_fp_mul";
        if (STALLS) begin
            name = {name, "_pipe with stalls"};
        end
        $display("%s: %0d vectors checked, %0d errors", name, checked, errors);
        if (errors != 0 || checked == 0) begin
            $fatal(1, "FAIL");
        end
        $finish;
    end

endmodule
