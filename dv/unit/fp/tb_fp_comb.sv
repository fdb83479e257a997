// Vector testbench for the combinational FP units
module tb_fp_comb;

    logic [31:0] in_a;
    logic [31:0] in_b;
    logic [31:0] max_out;
    logic [31:0] bf16_out;
    logic [31:0] fp16_out;
    logic [31:0] e4m3_out;
    logic [15:0] to_bf16_out;
    logic [15:0] to_fp16_out;

    lg_fp_max u_max (
        .in_a   (in_a),
        .in_b   (in_b),
        .out_max(max_out)
    );

    lg_fp_bf16_to_fp32 u_bf16 (
        .in_value (in_a[15:0]),
        .out_value(bf16_out)
    );

    lg_fp_fp16_to_fp32 u_fp16 (
        .in_value (in_a[15:0]),
        .out_value(fp16_out)
    );

    lg_fp_e4m3_to_fp32 u_e4m3 (
        .in_value (in_a[7:0]),
        .out_value(e4m3_out)
    );

    lg_fp_fp32_to_bf16 u_to_bf16 (
        .in_value (in_a),
        .out_value(to_bf16_out)
    );

    lg_fp_fp32_to_fp16 u_to_fp16 (
        .in_value (in_a),
        .out_value(to_fp16_out)
    );

    initial begin
        string       path;
        string       unit;
        int          fd;
        int          fields;
        longint      checked = 0;
        longint      errors = 0;
        logic [31:0] expected;
        logic [31:0] got;

        if (!$value$plusargs("vectors=%s", path) || !$value$plusargs("unit=%s", unit)) begin
            $fatal(1, "need +vectors= and +unit=");
        end
        fd = $fopen(path, "r");
        if (fd == 0) begin
            $fatal(1, "cannot open %s", path);
        end

        while (!$feof(fd)) begin
            fields = $fscanf(fd, "%h %h %h\n", in_a, in_b, expected);
            if (fields != 3) begin
                break;
            end
            #1;
            case (unit)
                "max":     got = max_out;
                "bf16":    got = bf16_out;
                "fp16":    got = fp16_out;
                "e4m3":    got = e4m3_out;
                "to_bf16": got = {16'h0000, to_bf16_out};
                "to_fp16": got = {16'h0000, to_fp16_out};
                default:   $fatal(1, "unknown unit %s", unit);
            endcase
            if (got !== expected) begin
                if (errors < 20) begin
                    $display("ERROR: %s %h %h: got %h expected %h", unit, in_a, in_b, got, expected);
                end
                errors++;
            end
            checked++;
        end

        $display("%s: %0d vectors checked, %0d errors", unit, checked, errors);
        if (errors != 0 || checked == 0) begin
            $fatal(1, "FAIL");
        end
        $finish;
    end

endmodule
