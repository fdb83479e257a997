#!/usr/bin/env python3
"""Write the reset-from-X testbench of a synthesized top module."""

import argparse
import re
import sys

# Outputs that must be known once reset has been applied
WATCHED = re.compile(r"(valid|ready|irq|addr|done)")
HANDSHAKE = re.compile(r"(valid|ready)$")


def read_ports(path, top):
    ports = []
    inside = False
    with open(path) as f:
        for text in f:
            if not inside:
                inside = re.match(r"\s*module\s+%s\s*\(" % re.escape(top), text) is not None
                continue
            if re.match(r"\s*endmodule", text):
                break
            match = re.match(r"\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", text)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, width, name))
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("out")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--run-cycles", type=int, default=600)
    parser.add_argument("--x-data", action="store_true",
                        help="drive inputs other than VALID and READY unknown")
    parser.add_argument("--low-in-reset", action="store_true",
                        help="VALID, READY and irq outputs must be low during reset")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = [name for _, _, name in ports]
    if "clk" not in names or "rst_n" not in names:
        print("no clk and rst_n ports found on %s in %s" % (args.top, args.netlist))
        return 1
    inputs = [(w, n) for d, w, n in ports if d == "input" and n not in ("clk", "rst_n")]
    outputs = [(w, n) for d, w, n in ports if d == "output"]
    watched = [(w, n) for w, n in outputs if WATCHED.search(n)]
    if not watched:
        print("no VALID, READY, interrupt or address outputs on %s" % args.top)
        return 1
    low = [(w, n) for w, n in watched if HANDSHAKE.search(n) or n == "irq"]

    lines = ["`timescale 1ns / 1ps", "", "module tb_gate_reset;", "",
             "    reg clk = 1'b0;", "    reg rst_n = 1'b0;", "", "    always #5 clk = ~clk;", ""]
    for width, name in inputs:
        lines.append("    reg [%d:0] %s;" % (width - 1, name))
    for width, name in outputs:
        lines.append("    wire [%d:0] %s;" % (width - 1, name))
    lines += ["", "    %s u_dut (" % args.top]
    lines.append(",\n".join("        .%s(%s)" % (n, n) for n in names))
    lines += ["    );", ""]

    # One bit per watched output, set while it holds an unknown bit
    lines.append("    wire [%d:0] unknown = {" % (len(watched) - 1))
    lines.append(",\n".join("        ^%s === 1'bx" % n for _, n in reversed(watched)))
    lines += ["    };", ""]
    lines.append("    wire [%d:0] raised = {" % (len(low) - 1))
    lines.append(",\n".join("        |%s !== 1'b0" % n for _, n in reversed(low)))
    lines += ["    };", ""]

    lines += ["    task report_unknown;", "        begin"]
    for k, (_, name) in enumerate(watched):
        lines.append("            if (unknown[%d]) $display(\"  unknown: %s = %%b\", %s);" % (k, name, name))
    lines += ["        end", "    endtask", ""]
    lines += ["    task report_raised;", "        begin"]
    for k, (_, name) in enumerate(low):
        lines.append("            if (raised[%d]) $display(\"  not low in reset: %s = %%b\", %s);" % (k, name, name))
    lines += ["        end", "    endtask", ""]

    lines += ["    integer cycle;", "    integer known_from;", "    integer failures;", "",
              "    initial begin"]
    for width, name in inputs:
        value = "{%d{1'b0}}" % width
        if args.x_data and not HANDSHAKE.search(name):
            value = "{%d{1'bx}}" % width
        lines.append("        %s = %s;" % (name, value))
    lines += [
        "        failures = 0;",
        "        known_from = -1;",
        "",
        "        // Reset: outputs are sampled at the falling edge after each rising one",
        "        for (cycle = 1; cycle <= %d; cycle = cycle + 1) begin" % args.reset_cycles,
        "            @(negedge clk);",
        "            if (unknown != 0) known_from = -1;",
        "            else if (known_from < 0) known_from = cycle;",
        "        end",
        "        if (unknown != 0) begin",
        "            $display(\"FAIL: outputs unknown after %d reset cycles\");" % args.reset_cycles,
        "            report_unknown;",
        "            failures = failures + 1;",
        "        end",
    ]
    if args.low_in_reset:
        lines += [
            "        if (raised != 0) begin",
            "            $display(\"FAIL: VALID, READY or irq outputs not low in reset\");",
            "            report_raised;",
            "            failures = failures + 1;",
            "        end",
        ]
    lines += [
        "        rst_n = 1'b1;",
        "",
        "        // After reset",
        "        for (cycle = 1; cycle <= %d; cycle = cycle + 1) begin" % args.run_cycles,
        "            @(negedge clk);",
        "            if (unknown != 0 && failures < 10) begin",
        "                $display(\"FAIL: outputs unknown %0d cycles after reset\", cycle);",
        "                report_unknown;",
        "                failures = failures + 1;",
        "            end",
        "        end",
        "",
        "        $display(\"%s: %d watched outputs (%d bits), known after %%0d of %d reset cycles\", known_from);"
        % (args.top, len(watched), sum(w for w, _ in watched), args.reset_cycles),
        "        if (failures == 0) $display(\"PASS: known through %d cycles after reset\");" % args.run_cycles,
        "        else $display(\"FAIL: %0d failures\", failures);",
        "        $finish;",
        "    end",
        "",
        "endmodule",
    ]
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
