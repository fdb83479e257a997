#!/usr/bin/env python3
"""Write the reset-from-X testbench of a synthesized top module."""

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
    low = [(w, n) for w, n in watched if HANDSHAKE.search(n) or n == "irq"]
    output_names = [n for _, n in outputs]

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

    # An address is also judged while the VALID of its channel is high
    lines.append("    wire [%d:0] unknown_with_valid = {" % (len(watched) - 1))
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
    lines += ["    wire [%d:0] control_mask = %d'b%s;" % (len(watched) - 1, len(watched), control), ""]
    lines += ["    reg [%d:0] raised_in_reset;" % (len(low) - 1), "    integer cycle;", "    integer known_from;",
              "    integer control_from;", "    integer low_from;", "    integer failures;", "    integer k;",
              "    integer last_unknown[0:%d];" % (len(watched) - 1),
              "    integer with_valid[0:%d];" % (len(watched) - 1), ""]

    lines += ["    task report;", "        begin"]
    for k, (_, name) in enumerate(watched):
        lines += [
            "            if (last_unknown[%d] == %d)" % (k, args.run_cycles),
            "                $display(\"  %s: unknown %d cycles after reset (%%b)\", %s);" % (name, args.run_cycles, name),
            "            else if (last_unknown[%d] >= 0)" % k,
            "                $display(\"  %s: unknown until %%0d cycles after reset\", last_unknown[%d]);" % (name, k),
            "            if (with_valid[%d] > 0)" % k,
            "                $display(\"  %s: unknown in %%0d cycles with its VALID high\", with_valid[%d]);" % (name, k),
        ]
    for k, (_, name) in enumerate(low):
        lines.append("            if (raised_in_reset[%d]) $display(\"  %s: not low in reset\");" % (k, name))
    lines += ["        end", "    endtask", ""]

    lines += ["    initial begin"]
    for width, name in inputs:
        value = "{%d{1'b0}}" % width
        if args.x_data and not HANDSHAKE.search(name):
            value = "{%d{1'bx}}" % width
        lines.append("        %s = %s;" % (name, value))
    lines += [
        "        failures = 0;",
        "        known_from = -1;",
        "        control_from = -1;",
        "        low_from = -1;",
        "        for (k = 0; k < %d; k = k + 1) begin" % len(watched),
        "            last_unknown[k] = -1;",
        "            with_valid[k] = 0;",
        "        end",
        "",
        "        // Reset: outputs are sampled at the falling edge after each rising one",
        "        for (cycle = 1; cycle <= %d; cycle = cycle + 1) begin" % args.reset_cycles,
        "            @(negedge clk);",
        "            if (unknown != 0) known_from = -1;",
        "            else if (known_from < 0) known_from = cycle;",
        "            if ((unknown & control_mask) != 0) control_from = -1;",
        "            else if (control_from < 0) control_from = cycle;",
        "            if (raised != 0) low_from = -1;",
        "            else if (low_from < 0) low_from = cycle;",
        "        end",
        "        for (k = 0; k < %d; k = k + 1) if (unknown[k]) last_unknown[k] = 0;" % len(watched),
        "        raised_in_reset = %s;" % ("raised" if args.low_in_reset else "0"),
        "        if (raised_in_reset != 0) failures = failures + 1;",
        "        if (%d && low_from != 1) failures = failures + 1;" % args.low_in_reset,
    ]
    lines += [
        "        rst_n = 1'b1;",
        "",
        "        // After reset",
        "        for (cycle = 1; cycle <= %d; cycle = cycle + 1) begin" % args.run_cycles,
        "            @(negedge clk);",
        "            for (k = 0; k < %d; k = k + 1) begin" % len(watched),
        "                if (unknown[k]) last_unknown[k] = cycle;",
        "                if (unknown_with_valid[k]) with_valid[k] = with_valid[k] + 1;",
        "            end",
        "        end",
        "        for (k = 0; k < %d; k = k + 1) begin" % len(watched),
        "            if (last_unknown[k] >= 0 || with_valid[k] > 0) failures = failures + 1;",
        "        end",
        "",
        "        $display(\"%s: %d watched outputs (%d bits)\");" % (args.top, len(watched), sum(w for w, _ in watched)),
        "        if (control_from < 0) $display(\"  VALID, READY and interrupt outputs not all known at the end of reset\");",
        "        else $display(\"  VALID, READY and interrupt outputs known after %%0d of %d reset cycles\", control_from);"
        % args.reset_cycles,
        "        if (known_from < 0) $display(\"  watched outputs not all known at the end of reset\");",
        "        else $display(\"  every watched output known after %%0d of %d reset cycles\", known_from);"
        % args.reset_cycles,
    ]
    if args.low_in_reset:
        lines += [
            "        if (low_from < 0) $display(\"  VALID, READY and interrupt outputs not all low at the end of reset\");",
            "        else $display(\"  VALID, READY and interrupt outputs low from reset cycle %0d on\", low_from);",
        ]
    lines += [
        "        report;",
        "        if (failures == 0) $display(\"PASS: every watched output known from the end of reset through %d cycles\");"
        % args.run_cycles,
        "        else $display(\"FAIL: %0d outputs unknown or not low\", failures);",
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
