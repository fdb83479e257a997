#!/usr/bin/env python3
"""Turn the ASAP7 cells of synthesized netlists into primitives of their Liberty functions.

Every combinational output becomes a UDP whose table holds the prime
implicants of the function and of its complement, so an unknown input gives
an unknown output only where the cell's output really depends on it. A flop
without set or reset becomes an edge-sensitive UDP. Other cells (latches,
clock gates, flops with set or reset) stay instances of the modules that
Yosys writes from the same Liberty files. With --flop-map every netlist
module also gets the X flop check of flop_check.py.
"""

import argparse
import gzip
import itertools
import json
import random
import re
import sys

import flop_check

TOKEN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*|[!*+()&|01]|\s+")

# Flop outputs change this long after the clock edge. With no delay, Icarus
# passes a flop's new value through the gates within the same time step,
# before the always blocks of RTL modules or the testbench sample that edge,
# so they would take it one cycle early.
TIMESCALE = "`timescale 1ns / 1ps\n"
FLOP_DELAY = "0.1"


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_liberty(paths):
    """Cell name -> {"outputs": {pin: function}, "ff": group or None, "other": bool}."""
    cells = {}
    for path in paths:
        cell = None
        pin = None
        group = None
        with open_text(path) as f:
            for text in f:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", text)
                if match:
                    cell = {"outputs": {}, "ff": None, "other": False}
                    cells[match.group(1)] = cell
                    pin = None
                    group = None
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)", text)
                if match:
                    group = {"vars": match.groups()}
                    cell["ff"] = group
                    continue
                if re.match(r"\s*(latch|statetable)\s*\(", text):
                    cell["other"] = True
                match = re.match(r"\s*(clocked_on|next_state|clear|preset)\s*:\s*\"([^\"]*)\"", text)
                if match and group is not None:
                    group[match.group(1)] = match.group(2)
                match = re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", text)
                if match:
                    pin = match.group(1)
                    group = None
                match = re.match(r"\s*function\s*:\s*\"([^\"]*)\"", text)
                if match and pin is not None:
                    cell["outputs"][pin] = match.group(1)
    return cells


def tokens(function):
    out = []
    position = 0
    while position < len(function):
        match = TOKEN.match(function, position)
        if match is None:
            raise ValueError("cannot read Liberty function %r" % function)
        position = match.end()
        if not match.group(0).isspace():
            out.append(match.group(0))
    return out


def inputs_of(function):
    return sorted({t for t in tokens(function) if re.match(r"[A-Za-z_]", t)})


def evaluate(function, values):
    text = []
    for token in tokens(function):
        if token == "!":
            text.append(" not ")
        elif token in ("*", "&"):
            text.append(" and ")
        elif token in ("+", "|"):
            text.append(" or ")
        elif token in ("0", "1", "(", ")"):
            text.append(token)
        else:
            text.append(str(values[token]))
    return 1 if eval("".join(text)) else 0


def prime_implicants(minterms):
    """Prime implicants as strings over 0, 1 and - (Quine-McCluskey)."""
    current = set(minterms)
    primes = set()
    while current:
        merged = set()
        used = set()
        for cube in current:
            for k, bit in enumerate(cube):
                if bit == "0":
                    other = cube[:k] + "1" + cube[k + 1:]
                    if other in current:
                        merged.add(cube[:k] + "-" + cube[k + 1:])
                        used.update((cube, other))
        primes |= current - used
        current = merged
    return primes


def combinational_udp(name, output, function):
    pins = inputs_of(function)
    ones = []
    zeros = []
    for bits in itertools.product("01", repeat=len(pins)):
        values = dict(zip(pins, (int(b) for b in bits)))
        (ones if evaluate(function, values) else zeros).append("".join(bits))
    rows = [(cube, "1") for cube in sorted(prime_implicants(ones))]
    rows += [(cube, "0") for cube in sorted(prime_implicants(zeros))]
    lines = ["primitive %s_%s (%s, %s);" % (name, output, output, ", ".join(pins)),
             "    output %s;" % output, "    input %s;" % ", ".join(pins), "    table"]
    for cube, value in rows:
        lines.append("        %s : %s;" % (" ".join("?" if c == "-" else c for c in cube), value))
    lines += ["    endtable", "endprimitive", ""]
    return pins, "\n".join(lines)


def flop_udp(name, output, function, group):
    """Edge-sensitive UDP of a flop whose next state is one input or its complement."""
    if "clear" in group or "preset" in group:
        return None
    clock = group.get("clocked_on", "")
    state = group.get("next_state", "")
    clock_match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", clock)
    state_match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", state)
    if clock_match is None or state_match is None or function.strip() not in group["vars"]:
        return None
    invert = (state_match.group(1) == "!") != (function.strip() == group["vars"][1])
    clock_pin = clock_match.group(2)
    data_pin = state_match.group(2)
    edge = "(10)" if clock_match.group(1) else "(01)"
    towards = "(?0)" if clock_match.group(1) else "(?1)"
    leave = "(?1)" if clock_match.group(1) else "(?0)"
    low, high = ("1", "0") if invert else ("0", "1")
    lines = ["primitive %s_%s (%s, %s, %s);" % (name, output, output, clock_pin, data_pin),
             "    output reg %s;" % output, "    input %s, %s;" % (clock_pin, data_pin), "    table",
             "        %s 0 : ? : %s;" % (edge, low),
             "        %s 1 : ? : %s;" % (edge, high),
             # An edge from or to x keeps a state that the data would not change
             "        %s 0 : %s : %s;" % (towards, low, low),
             "        %s 1 : %s : %s;" % (towards, high, high),
             "        %s ? : ? : -;" % leave,
             "        ? (??) : ? : -;",
             "    endtable", "endprimitive", ""]
    return [clock_pin, data_pin], "\n".join(lines)


def trial_udp(text, name, output):
    """The flop UDP with an input TRIAL for the X flop check.

    TRIAL is x in normal operation. At 0 or 1 it sets the output to that
    value, and its return to x sets the output to x.
    """
    lines = text.replace("primitive %s_%s (%s, " % (name, output, output),
                         "primitive %s_%s_trial (%s, " % (name, output, output), 1).split("\n")
    lines[0] = lines[0].replace(");", ", TRIAL);")
    lines[2] = lines[2].replace(";", ", TRIAL;")
    table = lines.index("    table")
    rows = [re.sub(r"^(\s+\S+ \S+) :", r"\1 x :", row) for row in lines[table + 1:lines.index("    endtable")]]
    forced = ["        ? ? 0 : ? : 0;", "        ? ? 1 : ? : 1;", "        ? ? (0x) : ? : x;",
              "        ? ? (1x) : ? : x;"]
    return "\n".join(lines[:table + 1] + forced + rows + lines[lines.index("    endtable"):])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("library", help="file for the primitives")
    parser.add_argument("netlist", help="file for the rewritten netlists")
    parser.add_argument("inputs", nargs="+", help="synthesized netlists")
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--init-seed", type=int,
                        help="start every flop from a random 0 or 1 drawn from this seed instead of X")
    parser.add_argument("--flop-map", help="add the X flop check to every module and write its flop map here")
    parser.add_argument("--rtl", help="RTL folder, which tells the X flop check the registers with a reset")
    args = parser.parse_args()
    draw = random.Random(args.init_seed) if args.init_seed is not None else None

    # Primitives of every cell output that has one
    cells = read_liberty(args.liberty)
    primitives = {}
    sequential = set()
    with open(args.library, "w") as out:
        out.write(TIMESCALE)
        for name, cell in sorted(cells.items()):
            if cell["other"]:
                continue
            table = {}
            for output, function in cell["outputs"].items():
                if cell["ff"] is not None:
                    made = flop_udp(name, output, function, cell["ff"])
                elif function.strip() in ("0", "1"):
                    made = (None, function.strip())
                else:
                    made = combinational_udp(name, output, function)
                if made is None:
                    table = None
                    break
                table[output] = made
            if not table:
                continue
            primitives[name] = {}
            if cell["ff"] is not None:
                sequential.add(name)
            for output, (pins, text) in table.items():
                primitives[name][output] = pins if pins is not None else text
                if pins is not None:
                    out.write(text + "\n")
                if pins is not None and name in sequential:
                    flavours = [text]
                    if args.flop_map:
                        flavours.append(trial_udp(text, name, output))
                        out.write(flavours[-1] + "\n")
                    for flavour in flavours:
                        for value in "01":
                            variant = re.sub(r"^primitive (\S+) ", r"primitive \1_init%s " % value, flavour)
                            variant = variant.replace("    table", "    initial %s = 1'b%s;\n    table" % (output, value), 1)
                            out.write(variant + "\n")

    # Instances of those cells become primitive instances; attributes are dropped
    replaced = 0
    kept = 0
    serial = 0
    module = None
    flops = None
    flop_map = {}
    rtl = flop_check.Rtl(args.rtl) if args.rtl else None
    with open(args.netlist, "w") as out:
        out.write(TIMESCALE)
        for path in args.inputs:
            with open(path) as f:
                lines = iter(f)
                for text in lines:
                    if re.match(r"\s*\(\*.*\*\)\s*$", text):
                        continue
                    start = re.match(r"\s*module\s+(\S+?)\s*\(", text)
                    if start:
                        module = start.group(1)
                        flops = flop_check.ModuleFlops(module, rtl)
                    if re.match(r"\s*endmodule\b", text) and args.flop_map and flops.count():
                        out.write(flops.check_code())
                        flop_map[flops.module] = flops.map_entry()
                    match = re.match(r"\s*(\w+)\s+(\S+)\s*\($", text.rstrip())
                    if not match or match.group(1) not in primitives:
                        if match and match.group(1) in cells:
                            kept += 1
                            sequential_cell = cells[match.group(1)]["ff"] is not None or cells[match.group(1)]["other"]
                            if args.flop_map and sequential_cell:
                                out.write(text)
                                text = kept_flop(cells[match.group(1)], match, lines, out, flops.add)
                        out.write(text)
                        continue
                    cell = match.group(1)
                    connections = {}
                    for pin_text in lines:
                        if re.match(r"\s*\);\s*$", pin_text):
                            break
                        pin = re.match(r"\s*\.(\w+)\((.*)\),?\s*$", pin_text)
                        if pin is None:
                            print("%s: cannot read connection %r of %s" % (path, pin_text, match.group(2)))
                            return 1
                        # A space ends an escaped name, so every net keeps one
                        connections[pin.group(1)] = pin.group(2).strip() + " "
                    else:
                        print("%s: instance %s has no end" % (path, match.group(2)))
                        return 1
                    noted = False
                    for output, pins in primitives[cell].items():
                        net = connections.get(output, "")
                        if not net.strip():
                            continue
                        if isinstance(pins, str):
                            out.write("  assign %s = 1'b%s;\n" % (net, pins))
                            continue
                        missing = [p for p in pins if not connections.get(p, "").strip()]
                        if missing:
                            print("%s: %s of %s is not connected" % (path, missing[0], match.group(2)))
                            return 1
                        serial += 1
                        delay = ""
                        variant = ""
                        inputs = ", ".join(connections[p] for p in pins)
                        if cell in sequential:
                            if args.flop_map and not noted:
                                trial = flops.add(match.group(2), cell, net, connections[pins[1]])
                                if trial:
                                    variant = "_trial"
                                    inputs += ", " + trial
                            noted = True
                            delay = " #%s" % FLOP_DELAY
                            if draw is not None:
                                variant += "_init%d" % draw.getrandbits(1)
                        out.write("  %s_%s%s%s g%d (%s, %s);\n" % (cell, output, variant, delay, serial, net,
                                                                 inputs))
                    replaced += 1
    print("%d cells turned into primitives, %d cells kept as modules" % (replaced, kept))
    if args.flop_map:
        with open(args.flop_map, "w") as f:
            json.dump(flop_map, f)
        print("%d flops in the X flop check, %d of them with a trial"
              % (sum(len(f) for m in flop_map.values() for sets in m.values() for f in sets),
                 sum(len(f) for m in flop_map.values() for f in m["trial"])))
    return 0


def kept_flop(cell, match, lines, out, add):
    """Copy a flop or latch that stays a module and note it for the X flop check.

    It gets no trial, so if it is X and its register has a reset in the RTL,
    the check fails it as not tried. Returns the line that ends the instance.
    """
    connections = {}
    for pin_text in lines:
        if re.match(r"\s*\);\s*$", pin_text):
            break
        out.write(pin_text)
        pin = re.match(r"\s*\.(\w+)\((.*)\),?\s*$", pin_text)
        if pin:
            connections[pin.group(1)] = pin.group(2).strip() + " "
    for output in cell["outputs"]:
        if connections.get(output, "").strip():
            add(match.group(2), match.group(1), connections[output], None)
            break
    return pin_text


if __name__ == "__main__":
    sys.exit(main())
