#!/usr/bin/env python3
"""Write the reset-from-X check of a synthesized top module, as a testbench or as an include."""

import argparse
import re
import sys

# Outputs that must be known once reset has been applied
WATCHED = re.compile(r"(valid|ready|irq|addr|done)")
HANDSHAKE = re.compile(r"(valid|ready)$")


def read_defines(path):
    defines = {}
    if path:
        with open(path) as f:
            for text in f:
                match = re.match(r"\s*`define\s+(\w+)\s+(.+?)\s*(//.*)?$", text)
                if match:
                    defines[match.group(1)] = match.group(2)
    return defines


def width_of(high, low, defines):
    """Width of a range whose bounds may use the defines (RTL) or not (netlist)."""
    if high is None:
        return 1
    bounds = []
    for bound in (high, low):
        text = re.sub(r"`(\w+)", lambda m: "(%s)" % defines[m.group(1)], bound)
        if not re.fullmatch(r"[0-9()+\-*/ ]+", text):
            raise ValueError("cannot size the range [%s:%s]" % (high, low))
        bounds.append(eval(text.replace("/", "//")))
    return abs(bounds[0] - bounds[1]) + 1


def read_ports(path, top, defines):
    """Ports of a module written by Yosys or in the RTL's one-port-a-line style."""
    ports = []
    inside = False
    with open(path) as f:
        for text in f:
            if not inside:
                inside = re.match(r"\s*module\s+%s\s*[#(]" % re.escape(top), text) is not None
                continue
            if re.match(r"\s*(endmodule|\);)", text):
                break
            match = re.match(r"\s*(input|output)\s+(?:wire\s+)?(?:\[([^:\]]+):([^\]]+)\]\s*)?(\w+)\s*[;,]?\s*$",
                             text)
            if match:
                direction, high, low, name = match.groups()
                ports.append((direction, width_of(high, low, defines), name))
    return ports


def check_lines(args, inputs, outputs, watched):
    """Signals and the reset_check task, which the case testbench includes as they are."""
    low = [(w, n) for w, n in watched if HANDSHAKE.search(n) or n == "irq"]
    output_names = [n for _, n in outputs]
    count = len(watched)
    run = args.run_cycles

    # One bit per watched output, set while it holds an unknown bit
    lines = ["    wire [%d:0] reset_unknown = {" % (count - 1)]
    lines.append(",\n".join("        ^%s === 1'bx" % n for _, n in reversed(watched)))
    lines += ["    };", ""]
    lines.append("    wire [%d:0] reset_raised = {" % (len(low) - 1))
    lines.append(",\n".join("        |%s !== 1'b0" % n for _, n in reversed(low)))
    lines += ["    };", ""]

    # An address is also judged while the VALID of its channel is high
    lines.append("    wire [%d:0] reset_unknown_with_valid = {" % (count - 1))
    terms = []
    for _, name in reversed(watched):
        valid = name.replace("addr", "valid")
        if "addr" in name and valid in output_names:
            terms.append("        %s !== 1'b0 && ^%s === 1'bx" % (valid, name))
        else:
            terms.append("        1'b0")
    lines.append(",\n".join(terms))
    lines += ["    };", ""]

    control = "".join("0" if "addr" in n else "1" for _, n in reversed(watched))
    lines += ["    wire [%d:0] reset_control_mask = %d'b%s;" % (count - 1, count, control), ""]
    lines += ["    event flop_check;", "    integer flop_check_busy = 0;", "    reg flop_check_lock = 1'b0;", ""]
    lines += ["    reg [%d:0] reset_raised_in_reset;" % (len(low) - 1), "    integer reset_cycle;",
              "    integer reset_known_from;", "    integer reset_control_from;", "    integer reset_low_from;",
              "    integer reset_failures;", "    integer reset_index;",
              "    integer reset_last_unknown[0:%d];" % (count - 1),
              "    integer reset_with_valid[0:%d];" % (count - 1), ""]

    lines += ["    task reset_report;", "        begin"]
    for k, (_, name) in enumerate(watched):
        lines += [
            "            if (reset_last_unknown[%d] == %d)" % (k, run),
            "                $display(\"  %s: unknown %d cycles after reset (%%b)\", %s);" % (name, run, name),
            "            else if (reset_last_unknown[%d] >= 0)" % k,
            "                $display(\"  %s: unknown until %%0d cycles after reset\", reset_last_unknown[%d]);"
            % (name, k),
            "            if (reset_with_valid[%d] > 0)" % k,
            "                $display(\"  %s: unknown in %%0d cycles with its VALID high\", reset_with_valid[%d]);"
            % (name, k),
        ]
    for k, (_, name) in enumerate(low):
        lines.append("            if (reset_raised_in_reset[%d]) $display(\"  %s: not low in reset\");" % (k, name))
    lines += ["        end", "    endtask", ""]

    lines += ["    task reset_check;", "        begin"]
    for width, name in inputs:
        value = "{%d{1'b0}}" % width
        if args.x_data and not HANDSHAKE.search(name):
            value = "{%d{1'bx}}" % width
        lines.append("            %s = %s;" % (name, value))
    lines += [
        "            rst_n = 1'b0;",
        "            reset_failures = 0;",
        "            reset_known_from = -1;",
        "            reset_control_from = -1;",
        "            reset_low_from = -1;",
        "            for (reset_index = 0; reset_index < %d; reset_index = reset_index + 1) begin" % count,
        "                reset_last_unknown[reset_index] = -1;",
        "                reset_with_valid[reset_index] = 0;",
        "            end",
        "",
        "            // Reset: outputs are sampled at the falling edge after each rising one",
        "            for (reset_cycle = 1; reset_cycle <= %d; reset_cycle = reset_cycle + 1) begin"
        % args.reset_cycles,
        "                @(negedge clk);",
        "                if (reset_unknown != 0) reset_known_from = -1;",
        "                else if (reset_known_from < 0) reset_known_from = reset_cycle;",
        "                if ((reset_unknown & reset_control_mask) != 0) reset_control_from = -1;",
        "                else if (reset_control_from < 0) reset_control_from = reset_cycle;",
        "                if (reset_raised != 0) reset_low_from = -1;",
        "                else if (reset_low_from < 0) reset_low_from = reset_cycle;",
        "            end",
        "            for (reset_index = 0; reset_index < %d; reset_index = reset_index + 1)" % count,
        "                if (reset_unknown[reset_index]) reset_last_unknown[reset_index] = 0;",
        "",
        "            // Netlist flops still X, listed with the clock held low in reset",
        "            flop_check_hold = 1'b1;",
        "            -> flop_check;",
        "            #0.001 wait (flop_check_busy == 0);",
        "            flop_check_hold = 1'b0;",
        "",
        "            reset_raised_in_reset = %s;" % ("reset_raised" if args.low_in_reset else "0"),
        "            if (reset_raised_in_reset != 0) reset_failures = reset_failures + 1;",
        "            if (%d && reset_low_from != 1) reset_failures = reset_failures + 1;" % args.low_in_reset,
        "            rst_n = 1'b1;",
        "",
        "            // After reset",
        "            for (reset_cycle = 1; reset_cycle <= %d; reset_cycle = reset_cycle + 1) begin" % run,
        "                @(negedge clk);",
        "                for (reset_index = 0; reset_index < %d; reset_index = reset_index + 1) begin" % count,
        "                    if (reset_unknown[reset_index]) reset_last_unknown[reset_index] = reset_cycle;",
        "                    if (reset_unknown_with_valid[reset_index])",
        "                        reset_with_valid[reset_index] = reset_with_valid[reset_index] + 1;",
        "                end",
        "            end",
        "            for (reset_index = 0; reset_index < %d; reset_index = reset_index + 1) begin" % count,
        "                if (reset_last_unknown[reset_index] >= 0 || reset_with_valid[reset_index] > 0)",
        "                    reset_failures = reset_failures + 1;",
        "            end",
        "",
        "            $display(\"%s: %d watched outputs (%d bits)\");" % (args.top, count, sum(w for w, _ in watched)),
        "            if (reset_control_from < 0)",
        "                $display(\"  VALID, READY and interrupt outputs not all known at the end of reset\");",
        "            else",
        "                $display(\"  VALID, READY and interrupt outputs known after %%0d of %d reset cycles\","
        " reset_control_from);" % args.reset_cycles,
        "            if (reset_known_from < 0) $display(\"  watched outputs not all known at the end of reset\");",
        "            else $display(\"  every watched output known after %%0d of %d reset cycles\", reset_known_from);"
        % args.reset_cycles,
    ]
    if args.low_in_reset:
        lines += [
            "            if (reset_low_from < 0)",
            "                $display(\"  VALID, READY and interrupt outputs not all low at the end of reset\");",
            "            else",
            "                $display(\"  VALID, READY and interrupt outputs low from reset cycle %0d on\","
            " reset_low_from);",
        ]
    lines += [
        "            reset_report;",
        "            if (reset_failures == 0)",
        "                $display(\"PASS: every watched output known from the end of reset through %d cycles\");"
        % run,
        "            else $display(\"FAIL: %0d outputs unknown or not low\", reset_failures);",
        "        end",
        "    endtask",
        "",
    ]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("out")
    parser.add_argument("--defines", help="header with the defines that RTL port ranges use")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--run-cycles", type=int, default=600)
    parser.add_argument("--x-data", action="store_true",
                        help="drive inputs other than VALID and READY unknown")
    parser.add_argument("--include", action="store_true",
                        help="write only the checks and the reset_check task, for a testbench that has the ports")
    parser.add_argument("--low-in-reset", action="store_true",
                        help="VALID, READY and irq outputs must be low from the first clock edge in reset")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top, read_defines(args.defines))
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
    harness = []
    if not args.include:
        harness = ["`timescale 1ns / 1ps", "", "module tb_gate_reset;", "",
                   "    reg clk = 1'b0;", "    reg rst_n = 1'b0;", "    reg flop_check_hold = 1'b0;", "",
                   "    always #5 if (!flop_check_hold) clk = ~clk;", ""]
        for width, name in inputs:
            harness.append("    reg [%d:0] %s;" % (width - 1, name))
        for width, name in outputs:
            harness.append("    wire [%d:0] %s;" % (width - 1, name))
        harness += ["", "    %s u_dut (" % args.top]
        harness.append(",\n".join("        .%s(%s)" % (n, n) for n in names))
        harness += ["    );", ""]
    lines = harness + check_lines(args, inputs, outputs, watched)
    if not args.include:
        lines += ["    initial begin", "        reset_check;", "        $finish;", "    end", "", "endmodule"]
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
